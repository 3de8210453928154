bind jm_dma_wr_buf jm_dma_wr_buf_chk #(
    .BUFFER_BEATS(BUFFER_BEATS),
    .BURSTS      (BURSTS)
) u_wr_buf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fill_data (fill_data),
    .fill_end  (fill_end),
    .beat_token(beat.token),
    .beat_len  (beat.len),
    .w_send    (w_send),
    .w_drop    (w_drop),
    .w_len     (w_len),
    .beats     (beats_q),
    .push_ptr  (push_ptr_q),
    .aw_ptr    (aw_ptr_q),
    .w_ptr     (w_ptr_q)
);
