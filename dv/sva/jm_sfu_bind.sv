bind jm_sfu jm_sfu_chk #(
    .LANES(LANES)
) u_sfu_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .vpu_sfu_valid_s0(vpu_sfu_valid_s0),
    .vpu_sfu_fn_s0   (vpu_sfu_fn_s0),
    .vpu_sfu_arg_s0  (vpu_sfu_arg_s0),
    .sfu_vpu_valid_o (sfu_vpu_valid_o),
    .sfu_vpu_result_o(sfu_vpu_result_o)
);
