bind jm_spad_bank jm_spad_bank_chk u_spad_bank_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .xbar_bank_valid_s1  (xbar_bank_valid_s1),
    .xbar_bank_write_s1  (xbar_bank_write_s1),
    .xbar_bank_partial_s1(xbar_bank_partial_s1),
    .request_valid_s2    (request_valid_s2),
    .request_partial_s2  (request_partial_s2),
    .merge_s3            (merge_s3),
    .ram_enable          (ram_enable),
    .ram_write           (ram_write)
);
