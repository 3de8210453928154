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
    .cmd_vpu_pp_valid   (cmd_vpu_pp_valid),
    .cmd_vpu_pp_ready   (cmd_vpu_pp_ready),
    .cmd_vpu_pp         (cmd_vpu_pp),
    .vpu_cmd_done_valid (vpu_cmd_done_valid),
    .acc_vpu_row_valid  (acc_vpu_row_valid),
    .acc_vpu_row_ready  (acc_vpu_row_ready),
    .acc_vpu_row        (acc_vpu_row),
    .vpu_spad_rd_valid  (vpu_spad_rd_valid),
    .vpu_spad_wr_valid  (vpu_spad_wr_valid),
    .spad_vpu_wr_ready  (spad_vpu_wr_ready),
    .vpu_spad_wr        (vpu_spad_wr),
    .job_active         (job_active),
    .job_pp             (job_pp),
    .job_row            (job_row),
    .job_rows           (job_rows),
    .pp_busy            (pp_busy),
    .src_beat_valid     (src_beat_valid),
    .src_beat_ready     (src_beat_ready),
    .src_row_last       (src_beat.row_last),
    .row_last_beat      (row_last_beat)
);

bind jm_vpu_out jm_vpu_out_chk #(
    .LINE_ADDR_W(LINE_ADDR_W)
) u_vpu_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .beat_push    (beat_push),
    .beat_in_ready(beat_in_ready),
    .red_flush    (red_flush),
    .red_in_ready (red_in_ready),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_req_line  (wr_req_line),
    .wr_meet      (wr_meet),
    .wr_defer     (wr_defer),
    .wr_show_b    (wr_show_b),
    .stage_a_line (stage_a_q.line),
    .stage_b_pp   (stage_b_q.pp),
    .stage_b_red  (stage_b_q.red),
    .stage_b_last (stage_b_q.last)
);

bind jm_vpu_src jm_vpu_src_chk #(
    .STREAMS     (STREAMS),
    .COUNT_W     (COUNT_W),
    .HOLD_COUNT_W(HOLD_COUNT_W)
) u_vpu_src_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .hold_rd          (hold_rd),
    .hold_data_valid_q(hold_data_valid_q),
    .rsp_here         (rsp_here),
    .outstanding_q    (outstanding_q),
    .gen_line_q       (gen_line_q),
    .hold_stored_q    (hold_stored_q)
);
