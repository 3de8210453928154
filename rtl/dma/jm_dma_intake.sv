module jm_dma_intake
  import jm_pkg::*;
  import jm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        job_valid,
    output logic        job_ready,
    input  jm_dma_job_t job,

    output logic                         desc_valid,
    input  logic                         desc_ready,
    output jm_dma_desc_t                 desc,
    output logic         [DMA_SEQ_W-1:0] desc_seq,

    input  logic          retire,
    output jm_dma_queue_e owner_source,
    output jm_job_t       owner_job,
    output logic          busy
);

  localparam int unsigned DESC_DEPTH = 2;

  typedef struct packed {
    jm_dma_queue_e source;
    jm_job_t job;
  } owner_t;

  typedef struct packed {
    logic [DMA_SEQ_W-1:0] seq;
    jm_dma_desc_t desc;
  } entry_t;

  logic [DMA_SEQ_W-1:0] seq_q;
  logic accept;
  logic owner_in_ready;
  logic owner_valid;
  owner_t owner_head;
  logic [$clog2(DMA_INFLIGHT+1)-1:0] owner_count;
  logic entry_in_ready;
  entry_t entry_head;
  logic [$clog2(DESC_DEPTH+1)-1:0] entry_count;

  assign job_ready = owner_in_ready && entry_in_ready;
  assign accept = job_valid && job_ready;

  // descriptor numbering
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (accept) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // owners in acceptance order, released by the engine's completions
  jm_fifo #(
      .T(owner_t),
      .DEPTH(DMA_INFLIGHT)
  ) u_owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (accept),
      .in_ready (owner_in_ready),
      .in_data  ({job.source, job.desc.job}),
      .out_valid(owner_valid),
      .out_ready(retire),
      .out_data (owner_head),
      .count    (owner_count)
  );

  // the address generator takes the next descriptor in the cycle its last burst leaves
  jm_fifo #(
      .T(entry_t),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (accept),
      .in_ready (entry_in_ready),
      .in_data  ({seq_q, job.desc}),
      .out_valid(desc_valid),
      .out_ready(desc_ready),
      .out_data (entry_head),
      .count    (entry_count)
  );

  assign desc = entry_head.desc;
  assign desc_seq = entry_head.seq;
  assign owner_source = owner_head.source;
  assign owner_job = owner_head.job;
  assign busy = owner_valid;

  /* verilator lint_off UNUSED */
  // occupancy is checked by the bound fifo checkers
  logic unused_counts;
  assign unused_counts = ^{owner_count, entry_count};
  /* verilator lint_on UNUSED */

endmodule
