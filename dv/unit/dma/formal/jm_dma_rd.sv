module jm_dma_rd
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

    output logic         dma_axi_ar_valid,
    input  logic         dma_axi_ar_ready,
    output jm_axi_addr_t dma_axi_ar,

    input  logic                   axi_dma_r_valid,
    output logic                   axi_dma_r_ready,
    input  jm_cfg#(BUILD)::axi_r_t axi_dma_r,

    output logic                      dma_spad_wr_valid,
    input  logic                      spad_dma_wr_ready,
    output jm_cfg#(BUILD)::spad_req_t dma_spad_wr
);

  jm_dma_engine_model u_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (job_valid),
      .job_ready (job_ready),
      .job       (job),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done      (done),
      .idle      (idle)
  );

  assign dma_axi_ar_valid = 1'b0;
  assign dma_axi_ar = '0;
  assign axi_dma_r_ready = 1'b1;
  assign dma_spad_wr_valid = 1'b0;
  assign dma_spad_wr = '0;

endmodule
