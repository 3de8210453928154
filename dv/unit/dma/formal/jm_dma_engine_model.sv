module jm_dma_engine_model
  import jm_pkg::*;
  import jm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        job_valid,
    output logic        job_ready,
    input  jm_dma_job_t job,

    output logic         done_valid,
    input  logic         done_ready,
    output jm_dma_done_t done,
    output logic         idle
);

  localparam int unsigned DEPTH = 2;

  typedef struct packed {
    jm_dma_queue_e source;
    jm_job_t job;
  } owner_t;

  // left undriven on purpose, the proof script turns them into free inputs
  logic take_free;
  logic finish_free;
  logic error_free;

  logic owner_valid;
  owner_t owner_head;
  logic in_ready;
  logic [$clog2(DEPTH+1)-1:0] count;

  // jobs complete in acceptance order, and a done is offered only with room behind it
  assign job_ready = in_ready && take_free;
  assign done_valid = owner_valid && finish_free && done_ready;
  assign idle = !owner_valid;

  jm_fifo #(
      .T(owner_t),
      .DEPTH(DEPTH)
  ) u_owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_valid && job_ready),
      .in_ready (in_ready),
      .in_data  ({job.source, job.desc.job}),
      .out_valid(owner_valid),
      .out_ready(done_valid),
      .out_data (owner_head),
      .count    (count)
  );

  always_comb begin
    done = '0;
    done.source = owner_head.source;
    done.done.job = owner_head.job;
    done.done.error = error_free;
  end

endmodule
