bind jm_mxu_top jm_perf_mon u_perf_mon (
    .clk(clk),
    .rst_n(rst_sync_n),
    .busy(cmd_regs_status.busy),
    .row_launch(feed_regs_row_launch),
    .feed_pass_valid(u_feed.launch_valid),
    .feed_pass_loaded(u_feed.bank_loaded_q[u_feed.launch_entry.bank]),
    .feed_writer_on_pass(u_feed.wt_wr_ptr_q == u_feed.launch_ptr_q),
    .feed_wt_line_valid(u_feed.wt_line_valid),
    .feed_act_row_valid(u_feed.act_row_valid),
    .walk_state(u_seq.u_walk.state_q),
    .walk_take_blocked_acc(acc_seq_owned[u_seq.u_walk.half_q]),
    .walk_take_blocked_c(u_seq.cmd_q.c_mem && (u_seq.c_credit < u_seq.c_credit_units)),
    .walk_tile_blocked    (u_seq.u_walk.state_q == 2'd2 && u_seq.u_walk.pass_last
        && !u_seq.u_walk.tile_room),
    .walk_group_valid(u_seq.group_valid),
    .walk_group_waiting(u_seq.group_head.staged && !u_seq.landed),
    .group_busy(u_seq.group_busy),
    .group_credit_wait    (u_seq.u_group.state_q == 3'd3 && u_seq.u_group.staged
        && !u_seq.u_group.credit_fire),
    .group_request_wait(u_seq.u_group.request_valid),
    .seq_state(u_seq.state_q)
);
