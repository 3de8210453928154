bind jm_mxu_top jm_release_chk #(
    .BUILD   (BUILD),
    .RELEASES(SB_RELEASES)
) u_release_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cmd_eng_abort(cmd_eng_abort),
    .cmd_sb_reg_valid(cmd_sb_reg_valid),
    .sb_cmd_reg_ready(sb_cmd_reg_ready),
    .cmd_sb_reg_id(cmd_sb_reg_id),
    .cmd_sb_reg_region(cmd_sb_reg_region),
    .cmd_sb_reg_used(cmd_sb_reg_used),
    .cmd_sb_reg_base(cmd_sb_reg_base),
    .cmd_sb_reg_end(cmd_sb_reg_end),
    .release_valid(unit_sb_release_valid),
    .release_id(unit_sb_release_id),
    .release_all(unit_sb_release_all),
    .release_region(unit_sb_release_region),
    .cmd_sb_flush_valid(cmd_sb_flush_valid),
    .cmd_sb_flush_ids(cmd_sb_flush_ids),
    .cmd_seq_mm_take(cmd_seq_mm_valid && cmd_seq_mm_ready),
    .cmd_seq_mm_job(cmd_seq_mm.job),
    .seq_cmd_done_valid(seq_cmd_done_valid),
    .seq_cmd_done(seq_cmd_done),
    .cmd_vpu_pp_take(cmd_vpu_pp_valid && cmd_vpu_pp_ready),
    .cmd_vpu_pp_job(cmd_vpu_pp.job),
    .vpu_cmd_done_valid(vpu_cmd_done_valid),
    .vpu_cmd_done(vpu_cmd_done),
    .dma_cmd_done_valid(dma_cmd_done_valid),
    .dma_cmd_done(dma_cmd_done),
    .feed_pass_push(seq_feed_pass_valid && seq_feed_pass_ready),
    .seq_cmd_id(u_seq.cmd_q.job.id),
    .feed_push_slot(u_feed.wr_ptr_q[1:0]),
    .feed_walk_slot({
      u_feed.scale_rd_ptr_q[1:0], u_feed.wt_rd_ptr_q[1:0], u_feed.act_rd_ptr_q[1:0]
    }),
    .feed_advance({
      u_feed.u_scale_walk.advance, u_feed.u_wt_walk.advance, u_feed.u_act_walk.advance
    }),
    .feed_queue_count({
      u_feed.u_scale_walk.queue_count_q,
      u_feed.u_wt_walk.queue_count_q,
      u_feed.u_act_walk.queue_count_q
    }),
    .feed_queue_wr({
      u_feed.u_scale_walk.queue_wr_q, u_feed.u_wt_walk.queue_wr_q, u_feed.u_act_walk.queue_wr_q
    }),
    .feed_queue_rd({
      u_feed.u_scale_walk.queue_rd_q, u_feed.u_wt_walk.queue_rd_q, u_feed.u_act_walk.queue_rd_q
    }),
    .feed_queue_line0({
      u_feed.u_scale_walk.queue_q[0].line,
      u_feed.u_wt_walk.queue_q[0].line,
      u_feed.u_act_walk.queue_q[0].line
    }),
    .feed_queue_line1({
      u_feed.u_scale_walk.queue_q[1].line,
      u_feed.u_wt_walk.queue_q[1].line,
      u_feed.u_act_walk.queue_q[1].line
    }),
    .feed_reader_take({u_feed.u_scale_reader.gen, u_feed.u_wt_reader.gen, u_feed.u_act_reader.gen}),
    .seq_rows_end(u_seq.mark),
    .seq_a_staged(u_seq.cmd_q.a_mem),
    .seq_b_staged(u_seq.cmd_q.b_mem),
    .seq_a_buffer_free(u_seq.u_credit.a_mark_release),
    .seq_a_buffer_mark(u_seq.u_credit.a_mark_head.mark),
    .seq_b_buffer_free(u_seq.u_credit.b_mark_release),
    .seq_b_buffer_mark(u_seq.u_credit.b_mark_head),
    .unit_spad_req_valid(unit_spad_req_valid),
    .unit_spad_req(unit_spad_req),
    .dma_rd_owner_valid(u_dma.u_rd.intake_busy),
    .dma_rd_owner_source(u_dma.u_rd.owner_source),
    .dma_rd_owner_job(u_dma.u_rd.owner_job),
    .dma_wr_accept(u_dma.u_wr.u_intake.accept),
    .dma_wr_accept_seq(u_dma.u_wr.u_intake.seq_q),
    .dma_wr_accept_source(u_dma.u_wr.job.source),
    .dma_wr_accept_job(u_dma.u_wr.job.desc.job),
    .dma_wr_span_push(u_dma.u_wr.span_push),
    .dma_wr_span_seq(u_dma.u_wr.burst.seq),
    .dma_wr_span_pop(u_dma.u_wr.span_pop),
    .dma_wr_read_load(u_dma.u_wr.rd_free && u_dma.u_wr.rd_issue)
);
