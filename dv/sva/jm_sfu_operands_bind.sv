bind jm_sfu_operands jm_sfu_operands_chk u_sfu_operands_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_tag  (out_tag),
    .out_vec  (out_vec)
);
