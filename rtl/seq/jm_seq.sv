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

  localparam int unsigned DRAIN_DEPTH = 2;
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned REQUEST_DEPTH = 8;
  localparam int unsigned DONE_DEPTH = 2;
  // C is stored in groups of 64 rows on both builds. Groups of R rows on the small build are
  // 1 KiB stores that crowd the prefetch out of the DMA queue.
  localparam int unsigned GROUP_ROWS = 64;
  localparam int unsigned GROUP_ROWS_LOG2 = $clog2(GROUP_ROWS);
  localparam int unsigned READY_W = 12;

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

  // queue levels and rooms that the logic does not need
  logic [$clog2(SLOTS+1)-1:0] group_count;
  logic [$clog2(SLOTS+1)-1:0] a_mark_level;
  logic [$clog2(SLOTS+1)-1:0] b_mark_level;
  logic [$clog2(REQUEST_DEPTH+1)-1:0] request_count;
  logic [$clog2(DRAIN_DEPTH+1)-1:0] drain_count;
  logic [$clog2(TRACK_DEPTH+1)-1:0] track_count;
  logic [$clog2(SLOTS+1)-1:0] store_count;
  logic [$clog2(DONE_DEPTH+1)-1:0] tile_done_count;
  logic [$clog2(DONE_DEPTH+1)-1:0] dma_done_count;
  logic a_mark_room;
  logic b_mark_room;
  logic store_room;
  logic tile_done_room;
  logic dma_done_room;

  // command register and start
  logic cmd_accept;
  logic slots_free;
  logic [1:0] a_credit_q;
  logic [1:0] b_credit_q;
  c_unit_t c_credit_q;

  assign cmd_seq_mm_ready = (state_q == SEQ_IDLE) && !abort;
  assign cmd_accept = cmd_seq_mm_valid && cmd_seq_mm_ready;
  assign slots_free = (a_credit_q == 2'(SLOTS)) && (b_credit_q == 2'(SLOTS))
      && (c_credit_q == c_unit_t'(C_UNITS));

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
      .a_credit     (a_credit_q),
      .b_credit     (b_credit_q),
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
      .c_credit           (c_credit_q),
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

  // staging buffers of A and B come back once every row handed before them was launched
  typedef struct packed {
    logic [1:0] count;
    logic [COUNT_W-1:0] mark;
  } release_t;

  logic [COUNT_W-1:0] rows_launched_q;
  logic a_mark_head_valid;
  release_t a_mark_head;
  logic a_mark_release;
  logic b_mark_head_valid;
  logic [COUNT_W-1:0] b_mark_head;
  logic b_mark_release;
  logic [COUNT_W-1:0] a_mark_distance;
  logic [COUNT_W-1:0] b_mark_distance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_launched_q <= '0;
    end else if (abort) begin
      rows_launched_q <= '0;
    end else if (feed_seq_row_launch) begin
      rows_launched_q <= rows_launched_q + COUNT_W'(1);
    end
  end

  jm_fifo #(
      .T    (release_t),
      .DEPTH(SLOTS)
  ) u_a_mark_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (a_mark_valid),
      .in_ready (a_mark_room),
      .in_data  ('{count: a_mark_count, mark: mark}),
      .out_valid(a_mark_head_valid),
      .out_ready(a_mark_release),
      .out_data (a_mark_head),
      .count    (a_mark_level)
  );

  jm_fifo #(
      .T    (logic [COUNT_W-1:0]),
      .DEPTH(SLOTS)
  ) u_b_mark_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (b_mark_valid),
      .in_ready (b_mark_room),
      .in_data  (mark),
      .out_valid(b_mark_head_valid),
      .out_ready(b_mark_release),
      .out_data (b_mark_head),
      .count    (b_mark_level)
  );

  assign a_mark_distance = rows_launched_q - a_mark_head.mark;
  assign b_mark_distance = rows_launched_q - b_mark_head;
  assign a_mark_release  = a_mark_head_valid && !a_mark_distance[COUNT_W-1] && !abort;
  assign b_mark_release  = b_mark_head_valid && !b_mark_distance[COUNT_W-1] && !abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_credit_q <= 2'(SLOTS);
      b_credit_q <= 2'(SLOTS);
    end else if (abort) begin
      a_credit_q <= 2'(SLOTS);
      b_credit_q <= 2'(SLOTS);
    end else begin
      a_credit_q <= a_credit_q - a_take + (a_mark_release ? a_mark_head.count : 2'd0);
      b_credit_q <= b_credit_q - 2'(b_take) + 2'(b_mark_release);
    end
  end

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
      .rows_launched     (rows_launched_q),
      .feed_seq_wt_loaded(feed_seq_wt_loaded),
      .room              (release_room),
      .seq_sb_release    (seq_sb_release)
  );

  // DMA queue, C stores ahead of prefetch
  logic store_valid;
  logic store_pop;
  logic store_group_last;
  mem_addr_t store_mem_addr;
  spad_addr_t store_spad_addr;
  logic [9:0] store_rows;
  jm_seq_store_t store_head;
  logic request_room;
  logic request_push;
  jm_seq_request_t request_in;
  logic request_valid;
  jm_seq_request_t request_head;
  logic dma_done;
  logic store_done;

  // a descriptor on offer keeps its source until taken
  logic offer_hold_q;
  logic offer_store_q;
  logic pick_store;

  assign pick_store = offer_hold_q ? offer_store_q : store_valid;
  assign seq_dma_desc_valid = (pick_store ? store_valid : fetch_valid) && request_room && !abort;
  assign request_push = seq_dma_desc_valid && seq_dma_desc_ready;
  assign store_pop = request_push && pick_store;
  assign fetch_ready = request_room && seq_dma_desc_ready && !pick_store && !abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_hold_q  <= 1'b0;
      offer_store_q <= 1'b0;
    end else begin
      offer_hold_q  <= seq_dma_desc_valid && !seq_dma_desc_ready;
      offer_store_q <= pick_store;
    end
  end

  always_comb begin
    seq_dma_desc = fetch_desc;
    request_in = '0;
    request_in.group_last = fetch_last;
    if (pick_store) begin
      seq_dma_desc = '0;
      seq_dma_desc.job = store_head.job;
      seq_dma_desc.store = 1'b1;
      seq_dma_desc.mem_addr = store_mem_addr;
      seq_dma_desc.spad_addr = store_spad_addr;
      seq_dma_desc.row_bytes = store_head.row_bytes;
      seq_dma_desc.count1 = 16'(store_rows);
      seq_dma_desc.count2 = 16'd1;
      seq_dma_desc.mem_stride1 = 32'(store_head.mem_stride);
      seq_dma_desc.spad_stride1 = store_head.spad_stride;
      request_in.store = 1'b1;
      request_in.group_last = 1'b0;
      request_in.tile_last = store_group_last;
      request_in.cmd_last = store_head.cmd_last && store_group_last;
      request_in.c_units = store_head.c_units;
    end
  end

  jm_fifo #(
      .T    (jm_seq_request_t),
      .DEPTH(REQUEST_DEPTH)
  ) u_request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (request_push),
      .in_ready (request_room),
      .in_data  (request_in),
      .out_valid(request_valid),
      .out_ready(dma_done),
      .out_data (request_head),
      .count    (request_count)
  );

  assign dma_done   = dma_seq_done_valid && request_valid && !abort;
  assign store_done = dma_done && request_head.store && !dma_seq_done.error;

  // landed groups against groups started by the walk
  logic [2:0] landed_q;
  logic [2:0] consumed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q   <= '0;
      consumed_q <= '0;
    end else if (abort) begin
      landed_q   <= '0;
      consumed_q <= '0;
    end else begin
      if (dma_done && !request_head.store && request_head.group_last && !dma_seq_done.error) begin
        landed_q <= landed_q + 3'd1;
      end
      if (group_consume) begin
        consumed_q <= consumed_q + 3'd1;
      end
    end
  end

  assign landed = (landed_q != consumed_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_credit_q <= c_unit_t'(C_UNITS);
    end else if (abort) begin
      c_credit_q <= c_unit_t'(C_UNITS);
    end else begin
      c_credit_q <= c_credit_q - (c_credit_take ? c_credit_units : '0)
          + ((store_done && request_head.tile_last) ? request_head.c_units : '0);
    end
  end

  // drain queue, forked to the accumulator and the post-processor
  logic drain_push_ready;
  logic drain_valid;
  logic drain_pop;
  jm_drain_t drain_head;
  logic drain_acc_sent_q;
  logic drain_vpu_sent_q;
  logic drain_acc_fire;
  logic drain_vpu_fire;
  logic track_push_ready;
  logic track_valid;
  jm_seq_tile_t track_in;
  jm_seq_tile_t track_head;
  logic track_pop;

  assign tile_room = drain_push_ready && track_push_ready && (store_room || !tile_track.c_mem)
      && (release_room || !tile_track.cmd_last);

  jm_fifo #(
      .T    (jm_drain_t),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (tile_push),
      .in_ready (drain_push_ready),
      .in_data  (tile_drain),
      .out_valid(drain_valid),
      .out_ready(drain_pop),
      .out_data (drain_head),
      .count    (drain_count)
  );

  assign seq_acc_drain_valid = drain_valid && !drain_acc_sent_q && !abort;
  assign seq_vpu_drain_valid = drain_valid && !drain_vpu_sent_q && !abort;
  assign seq_acc_drain = drain_head;
  assign seq_vpu_drain = drain_head;
  assign drain_acc_fire = seq_acc_drain_valid && seq_acc_drain_ready;
  assign drain_vpu_fire = seq_vpu_drain_valid && seq_vpu_drain_ready;
  assign drain_pop = drain_valid && !abort
      && (drain_acc_sent_q || drain_acc_fire) && (drain_vpu_sent_q || drain_vpu_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_acc_sent_q <= 1'b0;
      drain_vpu_sent_q <= 1'b0;
    end else if (abort || drain_pop) begin
      drain_acc_sent_q <= 1'b0;
      drain_vpu_sent_q <= 1'b0;
    end else begin
      if (drain_acc_fire) begin
        drain_acc_sent_q <= 1'b1;
      end
      if (drain_vpu_fire) begin
        drain_vpu_sent_q <= 1'b1;
      end
    end
  end

  // tiles waiting for their post-processor done
  assign track_in.job = tile_track.job;
  assign track_in.cmd_last = tile_track.cmd_last;
  assign track_in.c_mem = tile_track.c_mem;

  jm_fifo #(
      .T    (jm_seq_tile_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (tile_push),
      .in_ready (track_push_ready),
      .in_data  (track_in),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_head),
      .count    (track_count)
  );

  assign track_pop = vpu_seq_done_valid && track_valid && !abort;

  // C tiles held for their stores, at most one per C buffer
  logic store_tile_valid;
  logic store_tile_pop;

  jm_fifo #(
      .T    (jm_seq_store_t),
      .DEPTH(SLOTS)
  ) u_store_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (tile_push && tile_track.c_mem),
      .in_ready (store_room),
      .in_data  (tile_track.store),
      .out_valid(store_tile_valid),
      .out_ready(store_tile_pop),
      .out_data (store_head),
      .count    (store_count)
  );

  // C rows written by the post-processor and not yet stored
  logic row_written;
  logic [READY_W-1:0] rows_ready_q;
  logic [9:0] store_row_q;
  logic [9:0] store_rows_left;
  mem_addr_t group_mem_addr_q;
  spad_addr_t group_spad_addr_q;

  // rows of a tile with C in the scratchpad are not counted, so they never release a store
  assign row_written = vpu_seq_row_done && track_valid && track_head.c_mem && !abort;

  assign store_rows_left = store_head.rows - store_row_q;
  assign store_group_last = (store_rows_left <= 10'(GROUP_ROWS));
  assign store_rows = store_group_last ? store_rows_left : 10'(GROUP_ROWS);
  assign store_valid = store_tile_valid && (rows_ready_q >= READY_W'(store_rows));
  assign store_tile_pop = store_pop && store_group_last;
  assign store_mem_addr = (store_row_q == '0) ? store_head.mem_addr : group_mem_addr_q;
  assign store_spad_addr = (store_row_q == '0) ? store_head.spad_addr : group_spad_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_ready_q <= '0;
      store_row_q <= '0;
      group_mem_addr_q <= '0;
      group_spad_addr_q <= '0;
    end else if (abort) begin
      rows_ready_q <= '0;
      store_row_q  <= '0;
    end else begin
      rows_ready_q <= rows_ready_q + READY_W'(row_written)
          - (store_pop ? READY_W'(store_rows) : READY_W'(0));
      if (store_pop) begin
        store_row_q <= store_group_last ? 10'd0 : store_row_q + 10'(GROUP_ROWS);
        group_mem_addr_q <= store_mem_addr
            + (AXI_ADDR_W'(store_head.mem_stride) << GROUP_ROWS_LOG2);
        group_spad_addr_q <= store_spad_addr + (store_head.spad_stride << GROUP_ROWS_LOG2);
      end
    end
  end

  // command done, the first error of a job ends it and later reports of that job are dropped
  logic err_valid_q;
  jm_job_t err_job_q;
  logic tile_done_push;
  logic dma_done_push;
  jm_done_t tile_done;
  jm_done_t dma_done_record;
  logic tile_done_valid;
  jm_done_t tile_done_head;
  logic dma_done_valid;
  jm_done_t dma_done_head;

  always_comb begin
    tile_done = '0;
    tile_done.job = track_head.job;
    tile_done.cause = CAUSE_NONE;
    dma_done_record = dma_seq_done;
    if (!dma_seq_done.error) begin
      dma_done_record.cause = CAUSE_NONE;
      dma_done_record.addr  = '0;
    end
  end

  assign tile_done_push = track_pop && !track_head.c_mem && track_head.cmd_last
      && !(err_valid_q && (track_head.job == err_job_q));
  assign dma_done_push = dma_done && (dma_seq_done.error || (request_head.store
      && request_head.cmd_last)) && !(err_valid_q && (dma_seq_done.job == err_job_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_job_q   <= '0;
    end else if (abort) begin
      err_valid_q <= 1'b0;
    end else if (dma_done_push && dma_seq_done.error) begin
      err_valid_q <= 1'b1;
      err_job_q   <= dma_seq_done.job;
    end
  end

  assign stop = err_valid_q;

  jm_fifo #(
      .T    (jm_done_t),
      .DEPTH(DONE_DEPTH)
  ) u_tile_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (tile_done_push),
      .in_ready (tile_done_room),
      .in_data  (tile_done),
      .out_valid(tile_done_valid),
      .out_ready(!abort && !dma_done_valid),
      .out_data (tile_done_head),
      .count    (tile_done_count)
  );

  jm_fifo #(
      .T    (jm_done_t),
      .DEPTH(DONE_DEPTH)
  ) u_dma_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (dma_done_push),
      .in_ready (dma_done_room),
      .in_data  (dma_done_record),
      .out_valid(dma_done_valid),
      .out_ready(!abort),
      .out_data (dma_done_head),
      .count    (dma_done_count)
  );

  assign seq_cmd_done_valid = (tile_done_valid || dma_done_valid) && !abort;
  assign seq_cmd_done = dma_done_valid ? dma_done_head : tile_done_head;

  assign seq_cmd_idle = (state_q == SEQ_IDLE) && !group_busy && !walk_busy && !group_valid
      && !drain_valid && !track_valid && !store_tile_valid && !request_valid && !tile_done_valid
      && !dma_done_valid && (a_credit_q == 2'(SLOTS)) && (b_credit_q == 2'(SLOTS)) && feed_seq_idle
      && acc_seq_idle
      && vpu_seq_idle;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_levels;
  assign unused_levels = ^{group_count, a_mark_level, b_mark_level, request_count, drain_count,
                           track_count, store_count, tile_done_count, dma_done_count, a_mark_room,
                           b_mark_room, store_room, tile_done_room, dma_done_room};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
