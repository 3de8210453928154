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

  assign release_valid = 1'b0;
  assign release_id = '0;
  assign dma_axi_aw_valid = 1'b0;
  assign dma_axi_aw = '0;
  assign dma_axi_w_valid = 1'b0;
  assign dma_axi_w = '0;
  assign axi_dma_b_ready = 1'b1;
  assign dma_spad_rd_valid = 1'b0;
  assign dma_spad_rd = '0;

endmodule
