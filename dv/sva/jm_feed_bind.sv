bind jm_feed jm_feed_chk #(
    .BUILD(BUILD)
) u_feed_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmd_eng_abort       (cmd_eng_abort),
    .seq_feed_pass_valid (seq_feed_pass_valid),
    .seq_feed_pass_ready (seq_feed_pass_ready),
    .seq_feed_pass       (seq_feed_pass),
    .feed_seq_idle       (feed_seq_idle),
    .wt_loaded           (wt_loaded_q),
    .feed_array_tag      (feed_array_tag),
    .feed_array_wt       (feed_array_wt),
    .feed_colred_bscale  (feed_colred_bscale),
    .feed_regs_row_launch(feed_regs_row_launch)
);

bind jm_feed_reader jm_feed_reader_chk #(
    .BUILD(BUILD),
    .DEPTH(DEPTH)
) u_feed_reader_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .spad_req_valid(spad_req_valid),
    .spad_req_ready(spad_req_ready),
    .spad_req      (spad_req),
    .spad_rsp_valid(spad_rsp_valid),
    .flight_valid  (flight_q[SPAD_RD_LAT-1].valid),
    .land          (land),
    .land_ready    (fifo_in_ready),
    .credit        (credit_q)
);

bind jm_seq jm_seq_chk u_seq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_eng_abort      (cmd_eng_abort),
    .seq_cmd_done_valid (seq_cmd_done_valid),
    .seq_dma_desc_valid (seq_dma_desc_valid),
    .seq_feed_pass_valid(seq_feed_pass_valid),
    .seq_feed_pass_ready(seq_feed_pass_ready),
    .seq_feed_pass      (seq_feed_pass),
    .seq_acc_take_valid (seq_acc_take_valid),
    .seq_acc_take_half  (seq_acc_take_half),
    .acc_seq_owned      (acc_seq_owned),
    .seq_acc_drain_valid(seq_acc_drain_valid),
    .seq_acc_drain_ready(seq_acc_drain_ready),
    .seq_acc_drain      (seq_acc_drain),
    .seq_vpu_drain_valid(seq_vpu_drain_valid),
    .seq_vpu_drain_ready(seq_vpu_drain_ready),
    .seq_vpu_drain      (seq_vpu_drain)
);

bind jm_feed_tpose jm_feed_tpose_chk #(
    .LINE_BYTES(LINE_BYTES)
) u_feed_tpose_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .pass_valid(pass_valid),
    .pass_fp4  (pass_fp4),
    .pass_rows (pass_rows),
    .pass_done (pass_done),
    .line_valid(line_valid),
    .line_pop  (line_pop),
    .row_valid (row_valid),
    .row_pop   (row_pop),
    .fire      (fire),
    .block_end (block_end),
    .block_rows(block_rows),
    .full      (full_q),
    .fill_sel  (fill_sel_q),
    .read_sel  (read_sel_q),
    .read_idx  (read_idx_q),
    .count     (count_q)
);

bind jm_feed_wtcol jm_feed_wtcol_chk #(
    .BUILD(BUILD)
) u_feed_wtcol_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .pass_valid(pass_valid),
    .pass_lines(pass_lines),
    .pass_done (pass_done),
    .line_valid(line_valid),
    .line_pop  (line_pop),
    .tile_valid(tile_valid),
    .tile_free (tile_free),
    .tile_split(tile_split),
    .full      (full_q),
    .fill_sel  (fill_sel_q),
    .read_sel  (read_sel_q),
    .column_idx(column_idx_q)
);
