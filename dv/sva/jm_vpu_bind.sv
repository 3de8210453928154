bind jm_vpu jm_vpu_chk #(
    .BUILD(BUILD)
) u_vpu_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_eng_abort      (cmd_eng_abort),
    .seq_vpu_drain_valid(seq_vpu_drain_valid),
    .seq_vpu_drain_ready(seq_vpu_drain_ready),
    .seq_vpu_drain      (seq_vpu_drain),
    .vpu_seq_done_valid (vpu_seq_done_valid),
    .vpu_seq_idle       (vpu_seq_idle),
    .acc_vpu_row_valid  (acc_vpu_row_valid),
    .acc_vpu_row_ready  (acc_vpu_row_ready),
    .acc_vpu_row        (acc_vpu_row),
    .vpu_spad_rd_valid  (vpu_spad_rd_valid),
    .vpu_spad_wr_valid  (vpu_spad_wr_valid),
    .spad_vpu_wr_ready  (spad_vpu_wr_ready),
    .vpu_spad_wr        (vpu_spad_wr),
    .active_q           (active_q),
    .rows_done_q        (rows_done_q),
    .head_rows          (drain_head.rows)
);
