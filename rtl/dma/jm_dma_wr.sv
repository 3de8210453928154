module jm_dma_wr
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic hold,

    input logic    drop_valid,
    input jm_job_t drop_job,

    input  logic        job_valid,
    output logic        job_ready,
    input  jm_dma_job_t job,

    output logic         done_valid,
    input  logic         done_ready,
    output jm_dma_done_t done,
    output logic         idle,

    output logic                release_valid,
    output logic [CMD_ID_W-1:0] release_id,

    output logic         dma_axi_aw_valid,
    input  logic         dma_axi_aw_ready,
    output jm_axi_addr_t dma_axi_aw,

    output logic                   dma_axi_w_valid,
    input  logic                   dma_axi_w_ready,
    output jm_cfg#(BUILD)::axi_w_t dma_axi_w,

    input  logic      axi_dma_b_valid,
    output logic      axi_dma_b_ready,
    input  jm_axi_b_t axi_dma_b,

    output logic                      dma_spad_rd_valid,
    input  logic                      spad_dma_rd_ready,
    output jm_cfg#(BUILD)::spad_req_t dma_spad_rd,
    input  logic                      spad_dma_data_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_dma_data
);

  typedef jm_cfg#(BUILD) cfg;
  typedef jm_dma_cfg#(BUILD) dcfg;
  typedef dcfg::burst_t burst_t;
  typedef dcfg::line_span_t line_span_t;
  typedef dcfg::wr_beat_t wr_beat_t;

  localparam int unsigned LINE_ADDR_W = dcfg::LINE_ADDR_W;
  localparam int unsigned LINE_BITS = jm_spad_line_bytes(BUILD) * 8;
  // seven large lines cover issue, the four-cycle read latency and the pop, so one line per cycle holds
  localparam int unsigned LINE_DEPTH = 4096 / LINE_BITS - 1;
  localparam int unsigned CREDIT_W = $clog2(LINE_DEPTH + 1);
  // a burst waits in the plan for about eight cycles of line reads, so one-beat bursts need eight entries
  localparam int unsigned PLAN_DEPTH = 8;
  // descriptors between intake and their last burst, and command stores with lines still to return
  localparam int unsigned OWNER_DEPTH = 4;
  localparam int unsigned MARK_DEPTH = 4;
  localparam int unsigned LINE_COUNT_W = 16;

  logic desc_valid;
  logic desc_ready;
  jm_dma_desc_t desc;
  logic [DMA_SEQ_W-1:0] desc_seq;
  jm_dma_queue_e owner_source;
  jm_job_t owner_job;
  logic intake_busy;

  logic burst_valid;
  logic burst_ready;
  burst_t burst;
  logic agen_busy;
  logic fail_valid;
  logic [DMA_SEQ_W-1:0] fail_seq;
  logic burst_drop;

  logic discard;
  logic span_push;
  logic span_in_ready;
  line_span_t span_in;
  logic span_valid;
  logic span_pop;
  line_span_t span_head;
  logic [$clog2(PLAN_DEPTH+1)-1:0] span_count;
  logic plan_push;
  logic plan_in_ready;
  burst_t plan_in;
  logic plan_valid;
  logic plan_ready;
  burst_t plan_head;
  logic [$clog2(PLAN_DEPTH+1)-1:0] plan_count;

  logic rd_valid_q;
  logic [LINE_ADDR_W-1:0] rd_line_q;
  logic rd_free;
  logic rd_issue;
  logic rd_started_q;
  logic [LINE_ADDR_W-1:0] rd_next_q;
  logic [LINE_ADDR_W-1:0] rd_line;
  logic [CREDIT_W-1:0] credit_q;

  logic line_in_ready;
  logic line_valid;
  logic line_pop;
  cfg::spad_rsp_t line_rsp;
  logic [CREDIT_W-1:0] line_count;

  logic beat_valid;
  logic beat_ready;
  wr_beat_t beat;
  logic buf_done_valid;
  jm_done_t buf_done;

  logic intake_ready;
  logic owner_room;
  logic mark_room;
  logic burst_end;
  logic burst_take;

  assign job_ready = intake_ready && owner_room;

  jm_dma_intake u_intake (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid && owner_room),
      .job_ready   (intake_ready),
      .job         (job),
      .desc_valid  (desc_valid),
      .desc_ready  (desc_ready),
      .desc        (desc),
      .desc_seq    (desc_seq),
      .retire      (buf_done_valid),
      .owner_source(owner_source),
      .owner_job   (owner_job),
      .busy        (intake_busy)
  );

  jm_dma_agen #(
      .BUILD(BUILD),
      .BURST_BYTES(dcfg::WR_BURST_BYTES)
  ) u_agen (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (desc_valid),
      .job_ready  (desc_ready),
      .job        (desc),
      .job_seq    (desc_seq),
      .abort      (abort),
      .fail_valid (fail_valid),
      .fail_seq   (fail_seq),
      .drop_valid (drop_valid),
      .drop_job   (drop_job),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst      (burst),
      .burst_drop (burst_drop),
      .busy       (agen_busy)
  );

  // burst split into line reads and beat plans
  assign discard = !burst.marker && (abort || (fail_valid && (fail_seq == burst.seq)) || burst_drop);

  always_comb begin
    span_push = 1'b0;
    plan_push = 1'b0;
    burst_ready = 1'b0;
    plan_in = burst;
    if (burst_valid && (mark_room || !burst_end)) begin
      if (burst.marker || discard) begin
        plan_in.marker = 1'b1;
        plan_push = burst.desc_end;
        burst_ready = plan_in_ready;
      end else begin
        burst_ready = plan_in_ready && span_in_ready;
        plan_push   = burst_ready;
        span_push   = burst_ready && !burst.lines_none;
      end
    end
  end

  assign burst_take = burst_valid && burst_ready;

  assign span_in.first = burst.line_first;
  assign span_in.last = burst.line_last;

  jm_fifo #(
      .T(line_span_t),
      .DEPTH(PLAN_DEPTH)
  ) u_span_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (span_push),
      .in_ready (span_in_ready),
      .in_data  (span_in),
      .out_valid(span_valid),
      .out_ready(span_pop),
      .out_data (span_head),
      .count    (span_count)
  );

  jm_fifo #(
      .T(burst_t),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (plan_push),
      .in_ready (plan_in_ready),
      .in_data  (plan_in),
      .out_valid(plan_valid),
      .out_ready(plan_ready),
      .out_data (plan_head),
      .count    (plan_count)
  );

  // line reads, one per cycle against a credit for the line buffer
  assign rd_free  = !rd_valid_q || spad_dma_rd_ready;
  assign rd_issue = span_valid && rd_free && (credit_q < CREDIT_W'(LINE_DEPTH));
  assign rd_line  = rd_started_q ? rd_next_q : span_head.first;
  assign span_pop = rd_issue && (rd_line == span_head.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_line_q <= '0;
      rd_started_q <= 1'b0;
      rd_next_q <= '0;
    end else begin
      if (rd_free) begin
        rd_valid_q <= rd_issue;
        if (rd_issue) begin
          rd_line_q <= rd_line;
        end
      end
      if (rd_issue) begin
        rd_started_q <= !span_pop;
        rd_next_q <= rd_line + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (rd_issue != line_pop) begin
      credit_q <= rd_issue ? credit_q + 1'b1 : credit_q - 1'b1;
    end
  end

  always_comb begin
    dma_spad_rd = '0;
    dma_spad_rd.line = rd_line_q;
    dma_spad_rd.mask = '1;
  end

  assign dma_spad_rd_valid = rd_valid_q;

  // returned lines, space is reserved by the credit
  jm_fifo #(
      .T(cfg::spad_rsp_t),
      .DEPTH(LINE_DEPTH)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (spad_dma_data_valid),
      .in_ready (line_in_ready),
      .in_data  (spad_dma_data),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_rsp),
      .count    (line_count)
  );

  // The source of a command store is released once the data of its last line read has
  // returned. Lines return in the order their spans were queued, so the release waits for
  // the line count queued up to the store's last burst.
  typedef logic [LINE_COUNT_W-1:0] line_count_t;

  typedef struct packed {
    jm_dma_queue_e source;
    logic [CMD_ID_W-1:0] id;
  } owner_t;

  typedef struct packed {
    logic [CMD_ID_W-1:0] id;
    line_count_t mark;
  } mark_t;

  logic owner_valid;
  owner_t owner_head;
  logic [$clog2(OWNER_DEPTH+1)-1:0] owner_level;
  logic mark_push;
  logic mark_valid;
  mark_t mark_head;
  logic mark_pop;
  logic [$clog2(MARK_DEPTH+1)-1:0] mark_level;
  line_count_t span_lines;
  line_count_t lines_queued_q;
  line_count_t lines_returned_q;
  line_count_t mark_distance;

  jm_fifo #(
      .T    (owner_t),
      .DEPTH(OWNER_DEPTH)
  ) u_owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_valid && intake_ready),
      .in_ready (owner_room),
      .in_data  ('{source: job.source, id: job.desc.job.id}),
      .out_valid(owner_valid),
      .out_ready(burst_take && burst.desc_end),
      .out_data (owner_head),
      .count    (owner_level)
  );

  logic [LINE_ADDR_W-1:0] span_width;

  assign span_width = span_in.last - span_in.first;
  assign span_lines = line_count_t'(span_width) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_queued_q   <= '0;
      lines_returned_q <= '0;
    end else begin
      if (span_push) begin
        lines_queued_q <= lines_queued_q + span_lines;
      end
      if (spad_dma_data_valid) begin
        lines_returned_q <= lines_returned_q + 1'b1;
      end
    end
  end

  assign burst_end = burst.desc_end && owner_valid && (owner_head.source == DMA_QUEUE_CMD);
  assign mark_push = burst_take && burst_end && !abort;

  jm_fifo #(
      .T    (mark_t),
      .DEPTH(MARK_DEPTH)
  ) u_mark_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (mark_push),
      .in_ready (mark_room),
      .in_data  ('{id: owner_head.id, mark: lines_queued_q + (span_push ? span_lines : '0)}),
      .out_valid(mark_valid),
      .out_ready(mark_pop),
      .out_data (mark_head),
      .count    (mark_level)
  );

  assign mark_distance = lines_returned_q - mark_head.mark;
  assign mark_pop = mark_valid && !mark_distance[LINE_COUNT_W-1] && !abort;
  assign release_valid = mark_pop;
  assign release_id = mark_head.id;

  jm_dma_wr_pack #(
      .BUILD(BUILD)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .burst_valid(plan_valid),
      .burst_ready(plan_ready),
      .burst      (plan_head),
      .line_valid (line_valid),
      .line_ready (line_pop),
      .line_data  (line_rsp.data),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat       (beat)
  );

  jm_dma_wr_buf #(
      .BUILD(BUILD)
  ) u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .hold            (hold),
      .beat_valid      (beat_valid),
      .beat_ready      (beat_ready),
      .beat            (beat),
      .dma_axi_aw_valid(dma_axi_aw_valid),
      .dma_axi_aw_ready(dma_axi_aw_ready),
      .dma_axi_aw      (dma_axi_aw),
      .dma_axi_w_valid (dma_axi_w_valid),
      .dma_axi_w_ready (dma_axi_w_ready),
      .dma_axi_w       (dma_axi_w),
      .axi_dma_b_valid (axi_dma_b_valid),
      .axi_dma_b_ready (axi_dma_b_ready),
      .axi_dma_b       (axi_dma_b),
      .done_valid      (buf_done_valid),
      .done_ready      (done_ready),
      .done            (buf_done),
      .fail_valid      (fail_valid),
      .fail_seq        (fail_seq)
  );

  // completion with the owner of the oldest descriptor
  always_comb begin
    done_valid = buf_done_valid;
    done.source = owner_source;
    done.done = buf_done;
    done.done.job = owner_job;
  end

  assign idle = !intake_busy && !agen_busy;

  /* verilator lint_off UNUSED */
  // occupancy is checked by the bound fifo checkers
  logic unused_counts;
  assign unused_counts = ^{span_count, plan_count, line_count, line_in_ready, owner_level,
      mark_level};
  /* verilator lint_on UNUSED */

endmodule
