bind jm_mxu_top jm_acc_abort_chk #(
    .BUILD(BUILD)
) u_acc_abort_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .feed_array_tag(feed_array_tag),
    .colred_acc_upd(colred_acc_upd),
    .acc_seq_owned (acc_seq_owned),
    .abort_clear   (u_acc.abort_clear)
);
