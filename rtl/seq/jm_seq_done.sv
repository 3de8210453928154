module jm_seq_done
  import jm_pkg::*;
  import jm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic         track_pop,
    input jm_seq_tile_t track_head,

    input logic                       dma_done,
    input jm_done_t                   dma_seq_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input jm_seq_request_t            request_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [JOBS-1:0] job_busy,

    output logic                stop,
    output logic     [JOBS-1:0] failed,
    output logic                busy,
    output logic                seq_cmd_done_valid,
    output jm_done_t            seq_cmd_done
);

  // one record per job with descriptors in flight, and a failure can wait behind them
  localparam int unsigned DONE_DEPTH = 4;

  logic [JOBS-1:0] failed_q;
  logic tile_done_push;
  logic dma_done_push;
  jm_done_t tile_done;
  jm_done_t dma_done_record;
  logic tile_done_valid;
  jm_done_t tile_done_head;
  logic dma_done_valid;
  jm_done_t dma_done_head;
  logic dma_report;

  // levels and rooms that the logic does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic tile_done_room;
  logic dma_done_room;
  logic [$clog2(DONE_DEPTH+1)-1:0] tile_done_count;
  logic [$clog2(DONE_DEPTH+1)-1:0] dma_done_count;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // the first error of a job fails it, later reports of that job are dropped
  assign tile_done_push = track_pop && !track_head.c_mem && track_head.cmd_last
      && !failed_q[track_head.job.id];
  assign dma_done_push = dma_done && (dma_seq_done.error || (request_head.store
      && request_head.cmd_last)) && !failed_q[dma_seq_done.job.id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else if (abort) begin
      failed_q <= '0;
    end else if (dma_done_push && dma_seq_done.error) begin
      failed_q[dma_seq_done.job.id] <= 1'b1;
    end
  end

  assign stop   = (failed_q != '0);
  assign failed = failed_q;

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
      .out_ready(!abort && !dma_report),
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
      .out_ready(!abort && dma_report),
      .out_data (dma_done_head),
      .count    (dma_done_count)
  );

  // A failure is reported only once no descriptor of its job is on offer or in the DMA, so the
  // command retires after the last read beat and write response of its own bursts.
  assign dma_report = dma_done_valid && !(dma_done_head.error && job_busy[dma_done_head.job.id]);

  assign seq_cmd_done_valid = (tile_done_valid || dma_report) && !abort;
  assign seq_cmd_done = dma_report ? dma_done_head : tile_done_head;
  assign busy = tile_done_valid || dma_done_valid;

endmodule
