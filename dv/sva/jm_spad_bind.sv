bind jm_spad jm_spad_chk #(
    .BUILD      (BUILD),
    .BANKS      (BANKS),
    .LINE_BYTES (LINE_BYTES),
    .LINE_ADDR_W(LINE_ADDR_W)
) u_spad_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .unit_spad_req_valid(unit_spad_req_valid),
    .spad_unit_req_ready(spad_unit_req_ready),
    .unit_spad_req      (unit_spad_req),
    .spad_unit_rsp_valid(spad_unit_rsp_valid)
);
