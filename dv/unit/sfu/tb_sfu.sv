module tb_sfu
  import jm_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic       [LANES-1:0]       valid,
    input  logic       [LANES-1:0][ 3:0] fn,
    input  logic       [LANES-1:0][31:0] arg,
    output logic       [LANES-1:0]       result_valid,
    output logic       [LANES-1:0][31:0] result,
    output logic       [31:0]            latency
);

  jm_sfu_fn_e [LANES-1:0] fn_enum;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fn
    assign fn_enum[lane] = jm_sfu_fn_e'(fn[lane]);
  end

  assign latency = SFU_LATENCY;

  jm_sfu #(
      .LANES(LANES)
  ) u_sfu (
      .clk             (clk),
      .rst_n           (rst_n),
      .vpu_sfu_valid_s0(valid),
      .vpu_sfu_fn_s0   (fn_enum),
      .vpu_sfu_arg_s0  (arg),
      .sfu_vpu_valid_o (result_valid),
      .sfu_vpu_result_o(result)
  );

endmodule
