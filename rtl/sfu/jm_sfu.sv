module jm_sfu
  import jm_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic       [LANES-1:0]       vpu_sfu_valid_s0,
    input  jm_sfu_fn_e [LANES-1:0]       vpu_sfu_fn_s0,
    input  logic       [LANES-1:0][31:0] vpu_sfu_arg_s0,
    output logic       [LANES-1:0]       sfu_vpu_valid_o,
    output logic       [LANES-1:0][31:0] sfu_vpu_result_o
);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    jm_sfu_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (vpu_sfu_valid_s0[lane]),
        .in_fn     (vpu_sfu_fn_s0[lane]),
        .in_arg    (vpu_sfu_arg_s0[lane]),
        .out_valid (sfu_vpu_valid_o[lane]),
        .out_result(sfu_vpu_result_o[lane])
    );
  end

endmodule
