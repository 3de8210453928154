bind jm_acc jm_acc_chk #(
    .BUILD(BUILD)
) u_acc_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_eng_abort      (cmd_eng_abort),
    .colred_acc_upd     (colred_acc_upd),
    .seq_acc_take_valid (seq_acc_take_valid),
    .seq_acc_take_half  (seq_acc_take_half),
    .acc_seq_owned      (acc_seq_owned),
    .seq_acc_drain_valid(seq_acc_drain_valid),
    .seq_acc_drain_ready(seq_acc_drain_ready),
    .seq_acc_drain      (seq_acc_drain),
    .acc_seq_idle       (acc_seq_idle),
    .acc_vpu_row_valid  (acc_vpu_row_valid),
    .acc_vpu_row_ready  (acc_vpu_row_ready),
    .acc_vpu_row        (acc_vpu_row),
    .slice_wr_valid     (slice_wr_valid),
    .slice_wr_half      (slice_wr_half),
    .marker_set         (marker_set),
    .marker_half        (marker_half),
    .rd_issue           (rd_issue),
    .release_valid      (release_valid),
    .release_half       (release_half),
    .half_q             (half_q),
    .row_q              (row_q),
    .abort_clear        (abort_clear)
);

bind jm_acc_slice jm_acc_slice_chk #(
    .BUILD    (BUILD),
    .CHAIN    (CHAIN),
    .CHAIN_LAT(CHAIN_LAT)
) u_acc_slice_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .colred_slice_even_upd(colred_slice_even_upd),
    .colred_slice_odd_upd (colred_slice_odd_upd),
    .drain_slice_rd_en    (drain_slice_rd_en),
    .drain_slice_rd_half  (drain_slice_rd_half),
    .ram_rd_en            (ram_rd_en),
    .drain_half_q         (drain_half_q),
    .slice_drain_rd_data  (slice_drain_rd_data),
    .s0_valid             (ctrl_s0.valid),
    .s0_half              (ctrl_s0.half),
    .wr_valid             (ctrl_wr.valid),
    .adder_out_valid      (adder_out_valid),
    .s0_row               (ctrl_s0.row),
    .s0_first             (ctrl_s0.first),
    .s1_valid             (ctrl_s1.valid),
    .s1_first             (ctrl_s1.first),
    .match_wr_s1          (match_wr_s1),
    .match_h1_s1          (match_h1_s1),
    .match_late_s1        (match_late_s1)
);
