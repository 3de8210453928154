bind jm_colred jm_colred_chk #(
    .BUILD(BUILD)
) u_colred_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .array_colred_psum (array_colred_psum),
    .feed_colred_bscale(feed_colred_bscale),
    .colred_acc_upd    (colred_acc_upd)
);
