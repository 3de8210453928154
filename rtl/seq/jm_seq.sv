module jm_seq
  import jm_pkg::*;
  import jm_seq_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  logic        cmd_seq_mm_valid,
    output logic        cmd_seq_mm_ready,
    input  jm_mm_desc_t cmd_seq_mm,
    output logic        seq_cmd_done_valid,
    output jm_done_t    seq_cmd_done,
    input  logic        cmd_eng_abort,
    output logic        seq_cmd_idle,

    output logic         seq_dma_desc_valid,
    input  logic         seq_dma_desc_ready,
    output jm_dma_desc_t seq_dma_desc,
    input  logic         dma_seq_done_valid,
    input  jm_done_t     dma_seq_done,

    output logic     seq_feed_pass_valid,
    input  logic     seq_feed_pass_ready,
    output jm_pass_t seq_feed_pass,
    input  logic     feed_seq_idle,
    input  logic     feed_seq_row_launch,
    input  logic     feed_seq_wt_loaded,

    output jm_release_t [SEQ_RELEASES-1:0] seq_sb_release,

    output logic                       seq_acc_take_valid,
    output logic                       seq_acc_take_half,
    input  logic      [ACC_HALVES-1:0] acc_seq_owned,
    output logic                       seq_acc_drain_valid,
    input  logic                       seq_acc_drain_ready,
    output jm_drain_t                  seq_acc_drain,
    input  logic                       acc_seq_idle,

    output logic      seq_vpu_drain_valid,
    input  logic      seq_vpu_drain_ready,
    output jm_drain_t seq_vpu_drain,
    input  logic      vpu_seq_done_valid,
    input  logic      vpu_seq_row_done,
    input  logic      vpu_seq_idle
);

  localparam int unsigned SLOTS = 2;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_PLAN,
    SEQ_CHECK,
    SEQ_READY,
    SEQ_RUN
  } seq_state_e;

  seq_state_e state_q;
  jm_mm_desc_t cmd_q;
  jm_seq_plan_t plan;
  logic plan_valid;
  logic abort;
  logic stop;
  logic run_start;
  logic group_busy;
  logic walk_busy;

  assign abort = cmd_eng_abort;

  // the group queue is read through its valid and ready flags only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SLOTS+1)-1:0] group_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // command register and start
  logic cmd_accept;
  logic slots_free;
  logic [1:0] a_credit;
  logic [1:0] b_credit;
  c_unit_t c_credit;

  assign cmd_seq_mm_ready = (state_q == SEQ_IDLE) && !abort;
  assign cmd_accept = cmd_seq_mm_valid && cmd_seq_mm_ready;
  assign slots_free = (a_credit == 2'(SLOTS)) && (b_credit == 2'(SLOTS))
      && (c_credit == c_unit_t'(C_UNITS));

  // Buffers still held by earlier commands are kept as one span and one layout. A staged
  // command starts at once when its buffers lie outside that span, or when they are exactly the
  // same buffers, whose credits then pass from one command to the next in the same order.
  // Otherwise it waits until every buffer is free.
  typedef logic [SPAD_ADDR_W:0] span_t;
  typedef struct packed {
    spad_addr_t [1:0] a_slot;
    spad_addr_t [1:0] b_slot;
    spad_addr_t [1:0] c_slot;
    span_t end_addr;
  } layout_t;

  logic staged;
  layout_t layout;
  span_t held_lo_q;
  span_t held_hi_q;
  logic held_exact_q;
  layout_t held_layout_q;
  logic apart_q;
  logic same_q;

  assign staged = cmd_q.a_mem || cmd_q.b_mem || cmd_q.c_mem;
  assign layout = '{
          a_slot: plan.a_slot,
          b_slot: plan.b_slot,
          c_slot: plan.c_slot,
          end_addr: (span_t'(plan.c_slot[1]) << 1) - span_t'(plan.c_slot[0])
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apart_q <= 1'b0;
      same_q  <= 1'b0;
    end else if (state_q == SEQ_CHECK) begin
      apart_q <= (layout.end_addr <= held_lo_q) || (held_hi_q <= span_t'(cmd_q.staging_base));
      same_q  <= held_exact_q && (layout == held_layout_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_lo_q <= '0;
      held_hi_q <= '0;
      held_exact_q <= 1'b0;
      held_layout_q <= '0;
    end else if (run_start && staged) begin
      if (slots_free) begin
        held_lo_q <= span_t'(cmd_q.staging_base);
        held_hi_q <= layout.end_addr;
        held_exact_q <= 1'b1;
        held_layout_q <= layout;
      end else if (!same_q) begin
        held_lo_q <= (span_t'(cmd_q.staging_base) < held_lo_q) ? span_t'(cmd_q.staging_base) :
            held_lo_q;
        held_hi_q <= (layout.end_addr > held_hi_q) ? layout.end_addr : held_hi_q;
        held_exact_q <= 1'b0;
      end
    end
  end

  assign run_start = (state_q == SEQ_READY) && !abort && !stop
      && (slots_free || !staged || apart_q || same_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (cmd_accept) begin
      cmd_q <= cmd_seq_mm;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else if (abort) begin
      state_q <= SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE:  if (cmd_accept) state_q <= SEQ_PLAN;
        SEQ_PLAN:  if (plan_valid) state_q <= SEQ_CHECK;
        SEQ_CHECK: state_q <= SEQ_READY;
        SEQ_READY: if (run_start) state_q <= SEQ_RUN;
        SEQ_RUN:   if (!group_busy && !walk_busy) state_q <= SEQ_IDLE;
        default:   state_q <= SEQ_IDLE;
      endcase
    end
  end

  jm_seq_plan #(
      .BUILD(BUILD)
  ) u_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (cmd_accept),
      .cmd       (cmd_q),
      .plan_valid(plan_valid),
      .plan      (plan)
  );

  // group walk and operand prefetch
  logic [1:0] a_take;
  logic b_take;
  logic group_push_valid;
  logic group_push_ready;
  jm_seq_group_t group_push;
  logic group_valid;
  logic group_pop;
  jm_seq_group_t group_head;
  logic fetch_valid;
  logic fetch_ready;
  jm_dma_desc_t fetch_desc;
  logic fetch_last;

  jm_seq_group u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .stop         (stop),
      .start        (run_start),
      .cmd          (cmd_q),
      .plan         (plan),
      .busy         (group_busy),
      .a_credit     (a_credit),
      .b_credit     (b_credit),
      .a_take       (a_take),
      .b_take       (b_take),
      .group_valid  (group_push_valid),
      .group_ready  (group_push_ready),
      .group        (group_push),
      .request_valid(fetch_valid),
      .request_ready(fetch_ready),
      .request      (fetch_desc),
      .request_last (fetch_last)
  );

  jm_fifo #(
      .T    (jm_seq_group_t),
      .DEPTH(SLOTS)
  ) u_group_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (group_push_valid),
      .in_ready (group_push_ready),
      .in_data  (group_push),
      .out_valid(group_valid),
      .out_ready(group_pop),
      .out_data (group_head),
      .count    (group_count)
  );

  // pass walk
  logic landed;
  logic group_consume;
  logic c_credit_take;
  c_unit_t c_credit_units;
  logic a_mark_valid;
  logic [1:0] a_mark_count;
  logic b_mark_valid;
  logic [COUNT_W-1:0] mark;
  logic tile_room;
  logic tile_push;
  jm_drain_t tile_drain;
  jm_seq_track_t tile_track;

  jm_seq_walk u_walk (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .stop               (stop),
      .cmd                (cmd_q),
      .plan               (plan),
      .busy               (walk_busy),
      .group_valid        (group_valid),
      .group_ready        (group_pop),
      .group              (group_head),
      .group_landed       (landed),
      .group_consume      (group_consume),
      .c_credit           (c_credit),
      .c_credit_take      (c_credit_take),
      .c_credit_units     (c_credit_units),
      .seq_acc_take_valid (seq_acc_take_valid),
      .seq_acc_take_half  (seq_acc_take_half),
      .acc_seq_owned      (acc_seq_owned),
      .seq_feed_pass_valid(seq_feed_pass_valid),
      .seq_feed_pass_ready(seq_feed_pass_ready),
      .seq_feed_pass      (seq_feed_pass),
      .a_mark_valid       (a_mark_valid),
      .a_mark_count       (a_mark_count),
      .b_mark_valid       (b_mark_valid),
      .mark               (mark),
      .tile_room          (tile_room),
      .tile_push          (tile_push),
      .tile_drain         (tile_drain),
      .tile_track         (tile_track)
  );

  // staging buffer credits of A and B, the mark queue rooms are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic a_mark_room;
  logic b_mark_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ab_free;
  logic [COUNT_W-1:0] rows_launched;

  jm_seq_credit u_credit (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .a_take             (a_take),
      .b_take             (b_take),
      .a_credit           (a_credit),
      .b_credit           (b_credit),
      .ab_free            (ab_free),
      .a_mark_valid       (a_mark_valid),
      .a_mark_count       (a_mark_count),
      .a_mark_room        (a_mark_room),
      .b_mark_valid       (b_mark_valid),
      .b_mark_room        (b_mark_room),
      .mark               (mark),
      .feed_seq_row_launch(feed_seq_row_launch),
      .rows_launched      (rows_launched)
  );

  // early release of the scratchpad operands
  logic release_room;

  jm_seq_release u_release (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .stop              (stop),
      .cmd_last_pass     (tile_push && tile_track.cmd_last),
      .cmd_id            (cmd_q.job.id),
      .pass_handed       (seq_feed_pass_valid && seq_feed_pass_ready),
      .rows_mark         (mark),
      .rows_launched     (rows_launched),
      .feed_seq_wt_loaded(feed_seq_wt_loaded),
      .room              (release_room),
      .seq_sb_release    (seq_sb_release)
  );

  // drains and the tiles that wait for their post-processor done
  logic drain_valid;
  logic track_valid;
  logic track_pop;
  jm_seq_tile_t track_head;
  logic store_room;

  jm_seq_drain u_drain (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .tile_push          (tile_push),
      .tile_room          (tile_room),
      .tile_drain         (tile_drain),
      .tile_track         (tile_track),
      .store_room         (store_room),
      .release_room       (release_room),
      .seq_acc_drain_valid(seq_acc_drain_valid),
      .seq_acc_drain_ready(seq_acc_drain_ready),
      .seq_acc_drain      (seq_acc_drain),
      .seq_vpu_drain_valid(seq_vpu_drain_valid),
      .seq_vpu_drain_ready(seq_vpu_drain_ready),
      .seq_vpu_drain      (seq_vpu_drain),
      .vpu_seq_done_valid (vpu_seq_done_valid),
      .drain_valid        (drain_valid),
      .track_valid        (track_valid),
      .track_pop          (track_pop),
      .track_head         (track_head)
  );

  // row-group stores of C and the C buffer credits
  logic row_written;
  logic store_busy;
  logic store_valid;
  logic store_pop;
  jm_dma_desc_t store_desc;
  jm_seq_request_t store_kind;
  logic c_credit_return;
  c_unit_t c_return_units;

  // rows of a tile with C in the scratchpad are not counted, so they never release a store
  assign row_written = vpu_seq_row_done && track_valid && track_head.c_mem && !abort;

  jm_seq_store u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .tile_push      (tile_push),
      .tile_track     (tile_track),
      .store_room     (store_room),
      .store_busy     (store_busy),
      .row_written    (row_written),
      .store_valid    (store_valid),
      .store_pop      (store_pop),
      .store_desc     (store_desc),
      .store_kind     (store_kind),
      .c_credit_take  (c_credit_take),
      .c_credit_units (c_credit_units),
      .c_credit_return(c_credit_return),
      .c_return_units (c_return_units),
      .c_credit       (c_credit)
  );

  // DMA queue and completions
  logic [JOBS-1:0] failed;
  logic [JOBS-1:0] job_busy;
  logic request_valid;
  logic dma_done;
  jm_seq_request_t request_head;

  jm_seq_dma u_dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .stop              (stop),
      .failed            (failed),
      .store_valid       (store_valid),
      .store_pop         (store_pop),
      .store_desc        (store_desc),
      .store_kind        (store_kind),
      .fetch_valid       (fetch_valid),
      .fetch_ready       (fetch_ready),
      .fetch_desc        (fetch_desc),
      .fetch_last        (fetch_last),
      .seq_dma_desc_valid(seq_dma_desc_valid),
      .seq_dma_desc_ready(seq_dma_desc_ready),
      .seq_dma_desc      (seq_dma_desc),
      .dma_seq_done_valid(dma_seq_done_valid),
      .dma_seq_done      (dma_seq_done),
      .request_valid     (request_valid),
      .dma_done          (dma_done),
      .request_head      (request_head),
      .c_credit_return   (c_credit_return),
      .c_return_units    (c_return_units),
      .group_landed      (landed),
      .group_consume     (group_consume),
      .job_busy          (job_busy)
  );

  // command done
  logic done_busy;

  jm_seq_done u_done (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .track_pop         (track_pop),
      .track_head        (track_head),
      .dma_done          (dma_done),
      .dma_seq_done      (dma_seq_done),
      .request_head      (request_head),
      .job_busy          (job_busy),
      .stop              (stop),
      .failed            (failed),
      .busy              (done_busy),
      .seq_cmd_done_valid(seq_cmd_done_valid),
      .seq_cmd_done      (seq_cmd_done)
  );

  assign seq_cmd_idle = (state_q == SEQ_IDLE) && !group_busy && !walk_busy && !group_valid
      && !drain_valid && !track_valid && !store_busy && !request_valid && !done_busy && ab_free
      && feed_seq_idle && acc_seq_idle && vpu_seq_idle;

endmodule
