bind jm_pe_array jm_pe_array_chk #(
    .BUILD(BUILD)
) u_pe_array_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .feed_array_act   (feed_array_act),
    .feed_array_tag   (feed_array_tag),
    .feed_array_wt    (feed_array_wt),
    .array_colred_psum(array_colred_psum),
    .col_act_in       (col_act_in),
    .col_act_out      (col_act_out)
);
