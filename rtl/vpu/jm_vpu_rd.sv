module jm_vpu_rd
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic                                   vec_rd_valid,
    output logic                                   vec_rd_ready,
    input  logic [jm_cfg#(BUILD)::LINE_ADDR_W-1:0] vec_rd_line,
    output logic                                   vec_rsp_valid,

    input  logic                                   src_rd_valid,
    output logic                                   src_rd_ready,
    input  logic [jm_cfg#(BUILD)::LINE_ADDR_W-1:0] src_rd_line,
    output logic                                   src_rsp_valid,

    output logic                      vpu_spad_rd_valid,
    input  logic                      spad_vpu_rd_ready,
    output jm_cfg#(BUILD)::spad_req_t vpu_spad_rd,
    input  logic                      spad_vpu_data_valid,

    output logic [jm_cfg#(BUILD)::BANK_W-1:0] rd_bank,

    output logic busy
);

  localparam int unsigned SPAD_LAT = SPAD_RD_LAT;
  localparam int unsigned LINE_ADDR_W = jm_cfg#(BUILD)::LINE_ADDR_W;
  localparam int unsigned BANK_W = jm_cfg#(BUILD)::BANK_W;

  logic hold_valid_q;
  logic hold_vec_q;
  logic [LINE_ADDR_W-1:0] hold_line_q;
  logic [BANK_W-1:0] hold_bank_q;
  logic [LINE_ADDR_W-1:0] next_line;
  logic free;
  logic accept;
  logic [SPAD_LAT-1:0] owner_q;
  logic [SPAD_LAT-1:0] live_q;

  // drain vectors first, responses return in order
  assign free = !hold_valid_q || spad_vpu_rd_ready;
  assign vec_rd_ready = free;
  assign src_rd_ready = free && !vec_rd_valid;
  assign accept = hold_valid_q && spad_vpu_rd_ready;
  assign next_line = vec_rd_valid ? vec_rd_line : src_rd_line;

  // a request once shown is held until taken, also through an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_vec_q   <= 1'b0;
      hold_line_q  <= '0;
      hold_bank_q  <= '0;
    end else if (free) begin
      hold_valid_q <= vec_rd_valid || src_rd_valid;
      hold_vec_q   <= vec_rd_valid;
      hold_line_q  <= next_line;
      hold_bank_q  <= jm_cfg#(BUILD)::spad_bank_of(next_line);
    end
  end

  assign vpu_spad_rd_valid = hold_valid_q;
  assign vpu_spad_rd.write = 1'b0;
  assign vpu_spad_rd.line = hold_line_q;
  assign vpu_spad_rd.mask = '0;
  assign vpu_spad_rd.data = '0;
  assign rd_bank = hold_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
      live_q  <= '0;
    end else begin
      owner_q <= {owner_q[SPAD_LAT-2:0], hold_vec_q};
      live_q  <= {live_q[SPAD_LAT-2:0], accept && !abort};
      if (abort) begin
        live_q <= '0;
      end
    end
  end

  // reads issued before an abort still return their data, which is dropped here
  assign vec_rsp_valid = spad_vpu_data_valid && live_q[SPAD_LAT-1] && owner_q[SPAD_LAT-1];
  assign src_rsp_valid = spad_vpu_data_valid && live_q[SPAD_LAT-1] && !owner_q[SPAD_LAT-1];

  assign busy = hold_valid_q || (live_q != '0);

endmodule
