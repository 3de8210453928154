module jm_cmd_formal
  import jm_pkg::*;
  import jm_cmd_pkg::*;
#(
    parameter bit STRICT_STOP = 1'b0,
    parameter bit ABORT_HOLD  = 1'b0
) (
    input logic clk,

    // register side
    input logic              abort,
    input logic [SLOT_W-1:0] tail,

    // command source, raw bits as read by the decoder stand-in
    input logic       fetch_valid,
    input logic [7:0] fetch_bits,

    // engines
    input logic [2:0]               eng_ready,
    input logic [2:0]               eng_done,
    input logic [2:0][CMD_ID_W-1:0] eng_done_id,
    input logic [2:0]               eng_error,
    input logic                     dma_idle,
    input logic                     seq_idle,

    // scoreboard
    input logic                    sb_reg_ready,
    input logic [RETIRE_DEPTH-1:0] sb_granted,
    input logic                    sb_idle,

    // record and signal writes
    input logic aw_ready,
    input logic w_ready,
    input logic b_valid
);

  localparam jm_build_e BUILD = JM_BUILD_SMALL;
  localparam int unsigned IDS = RETIRE_DEPTH;
  localparam int unsigned ENGINES = 3;
  localparam int unsigned RING_LOG2 = 3;
  localparam logic [SLOT_W-1:0] RING_MASK = SLOT_W'((1 << RING_LOG2) - 1);

  typedef jm_cfg#(BUILD) cfg;

  logic rst_n;
  logic initial_q = 1'b1;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assign rst_n = !initial_q;

  // register inputs, ring of eight slots and a fixed tail
  jm_regs_cmd_t ctrl;
  jm_cmd_regs_t status;

  always_comb begin
    ctrl = '0;
    ctrl.enable = 1'b1;
    ctrl.abort = abort;
    ctrl.ring_log2 = 5'(RING_LOG2);
    ctrl.tail = tail;
  end

  always_comb begin
    assume (tail <= RING_MASK);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (tail == $past(tail));
    end
  end

  cfg::axi_r_t r_beat;
  cfg::axi_w_t w_beat;
  jm_axi_addr_t ar;
  jm_axi_addr_t aw;
  jm_axi_b_t b;
  logic ar_valid;
  logic r_ready;
  logic aw_valid;
  logic w_valid;
  logic b_ready;

  always_comb begin
    r_beat = '0;
    r_beat.data[7:0] = fetch_bits;
    b = '0;
  end

  // engine and scoreboard ports
  logic [ENGINES-1:0] eng_valid;
  logic [ENGINES-1:0][CMD_ID_W-1:0] eng_id;
  logic [ENGINES-1:0] done_valid;
  jm_done_t [ENGINES-1:0] done;
  jm_dma_desc_t dma_desc;
  jm_mm_desc_t mm_desc;
  jm_pp_desc_t pp_desc;
  logic eng_abort;

  /* verilator lint_off UNUSEDSIGNAL */
  logic sb_reg_valid;
  logic [CMD_ID_W-1:0] sb_reg_id;
  logic [REGION_W-1:0] sb_reg_region;
  logic sb_reg_used;
  logic sb_reg_write;
  logic [SPAD_ADDR_W-1:0] sb_reg_base;
  logic [SPAD_ADDR_W:0] sb_reg_end;
  logic sb_reg_last;
  logic sb_oldest_valid;
  logic [CMD_ID_W-1:0] sb_oldest_id;
  logic [SB_RELEASES-1:0] sb_release_valid;
  logic [SB_RELEASES-1:0][CMD_ID_W-1:0] sb_release_id;
  logic sb_flush_valid;
  logic [RETIRE_DEPTH-1:0] sb_flush_ids;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      done[e] = '0;
      done[e].job.id = eng_done_id[e];
      done[e].error = eng_error[e];
      done[e].cause = eng_error[e] ? CAUSE_READ_SLVERR : CAUSE_NONE;
    end
  end

  assign eng_id[0] = dma_desc.job.id;
  assign eng_id[1] = mm_desc.job.id;
  assign eng_id[2] = pp_desc.job.id;

  jm_cmd #(
      .BUILD(BUILD)
  ) u_cmd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_cmd_ctrl       (ctrl),
      .cmd_regs_status     (status),
      .cmd_axi_ar_valid    (ar_valid),
      .cmd_axi_ar_ready    (1'b1),
      .cmd_axi_ar          (ar),
      .axi_cmd_r_valid     (fetch_valid),
      .axi_cmd_r_ready     (r_ready),
      .axi_cmd_r           (r_beat),
      .cmd_axi_aw_valid    (aw_valid),
      .cmd_axi_aw_ready    (aw_ready),
      .cmd_axi_aw          (aw),
      .cmd_axi_w_valid     (w_valid),
      .cmd_axi_w_ready     (w_ready),
      .cmd_axi_w           (w_beat),
      .axi_cmd_b_valid     (b_valid),
      .axi_cmd_b_ready     (b_ready),
      .axi_cmd_b           (b),
      .cmd_dma_desc_valid  (eng_valid[0]),
      .cmd_dma_desc_ready  (eng_ready[0]),
      .cmd_dma_desc        (dma_desc),
      .dma_cmd_done_valid  (done_valid[0]),
      .dma_cmd_done        (done[0]),
      .cmd_seq_mm_valid    (eng_valid[1]),
      .cmd_seq_mm_ready    (eng_ready[1]),
      .cmd_seq_mm          (mm_desc),
      .seq_cmd_done_valid  (done_valid[1]),
      .seq_cmd_done        (done[1]),
      .cmd_vpu_pp_valid    (eng_valid[2]),
      .cmd_vpu_pp_ready    (eng_ready[2]),
      .cmd_vpu_pp          (pp_desc),
      .vpu_cmd_done_valid  (done_valid[2]),
      .vpu_cmd_done        (done[2]),
      .cmd_eng_abort       (eng_abort),
      .dma_cmd_idle        (dma_idle),
      .seq_cmd_idle        (seq_idle),
      .cmd_sb_reg_valid    (sb_reg_valid),
      .sb_cmd_reg_ready    (sb_reg_ready),
      .cmd_sb_reg_id       (sb_reg_id),
      .cmd_sb_reg_region   (sb_reg_region),
      .cmd_sb_reg_used     (sb_reg_used),
      .cmd_sb_reg_write    (sb_reg_write),
      .cmd_sb_reg_base     (sb_reg_base),
      .cmd_sb_reg_end      (sb_reg_end),
      .cmd_sb_reg_last     (sb_reg_last),
      .cmd_sb_oldest_valid (sb_oldest_valid),
      .cmd_sb_oldest_id    (sb_oldest_id),
      .cmd_sb_release_valid(sb_release_valid),
      .cmd_sb_release_id   (sb_release_id),
      .cmd_sb_flush_valid  (sb_flush_valid),
      .cmd_sb_flush_ids    (sb_flush_ids),
      .sb_cmd_granted      (sb_granted),
      .sb_cmd_idle         (sb_idle)
  );

  // events inside the command processor
  logic issue;
  logic push;
  logic pop;
  logic finish;
  logic [CMD_ID_W-1:0] push_id;
  logic [CMD_ID_W-1:0] pop_id;
  logic [CMD_ID_W-1:0] oldest_id;
  jm_cmd_kind_e issue_kind;
  logic issue_engine;
  logic [1:0] issue_target;

  assign issue = u_cmd.dec_valid && u_cmd.dec_ready;
  assign issue_kind = u_cmd.dec.kind;
  assign issue_engine = (issue_kind == KIND_DMA) || (issue_kind == KIND_MM) ||
      (issue_kind == KIND_PP);
  assign issue_target = (issue_kind == KIND_MM) ? 2'd1 : (issue_kind == KIND_PP) ? 2'd2 : 2'd0;
  assign push = u_cmd.rq_push;
  assign push_id = u_cmd.rq_wr;
  assign pop = u_cmd.rq_pop;
  assign pop_id = u_cmd.rq_rd;
  assign oldest_id = u_cmd.rq_rd;
  assign finish = (u_cmd.ctl.state == 2'd3);

  // engine stand-ins take descriptors and complete them in any order, and drop all on abort
  logic [ENGINES-1:0][IDS-1:0] held_q;
  logic [ENGINES-1:0] accept;

  assign accept = eng_valid & eng_ready & {ENGINES{!eng_abort}};

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      done_valid[e] = eng_done[e] && held_q[e][eng_done_id[e]] && !eng_abort;
    end
    assume (!dma_idle || held_q[0] == '0);
    assume (!seq_idle || (held_q[1] == '0 && held_q[2] == '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || eng_abort) begin
      held_q <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (done_valid[e]) begin
          held_q[e][eng_done_id[e]] <= 1'b0;
        end
        if (accept[e]) begin
          held_q[e][eng_id[e]] <= 1'b1;
        end
      end
    end
  end

  // command state by retirement queue entry
  logic [IDS-1:0] live_q;
  logic [IDS-1:0] engine_q;
  logic [IDS-1:0][1:0] target_q;
  logic [IDS-1:0] dispatched_q;
  logic [IDS-1:0] complete_q;
  logic [IDS-1:0][SLOT_W-1:0] slot_q;
  logic [CMD_ID_W-1:0] next_pop_q;
  logic fail_q;
  logic [CMD_ID_W-1:0] fail_id_q;
  logic fail_now;
  logic [CMD_ID_W-1:0] fail_now_id;

  function automatic logic [CMD_ID_W-1:0] age(logic [CMD_ID_W-1:0] id, logic [CMD_ID_W-1:0] oldest);
    return id - oldest;
  endfunction

  // failures seen this cycle, the oldest one wins
  always_comb begin
    fail_now = issue && (issue_kind == KIND_FAIL);
    fail_now_id = push_id;
    for (int e = 0; e < ENGINES; e++) begin
      if (done_valid[e] && eng_error[e] && (u_cmd.ctl.state == 2'd0) && (!fail_now || age(
              eng_done_id[e], oldest_id
          ) < age(
              fail_now_id, oldest_id
          ))) begin
        fail_now = 1'b1;
        fail_now_id = eng_done_id[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || finish) begin
      live_q       <= '0;
      engine_q     <= '0;
      dispatched_q <= '0;
      complete_q   <= '0;
      next_pop_q   <= '0;
      fail_q       <= 1'b0;
    end else begin
      if (push) begin
        live_q[push_id]       <= 1'b1;
        engine_q[push_id]     <= issue && issue_engine;
        target_q[push_id]     <= issue_target;
        dispatched_q[push_id] <= 1'b0;
        complete_q[push_id]   <= 1'b0;
        slot_q[push_id]       <= issue ? u_cmd.dec.slot : u_cmd.sig_slot_q;
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (accept[e]) begin
          dispatched_q[eng_id[e]] <= 1'b1;
        end
        if (done_valid[e] && u_cmd.ctl.state == 2'd0) begin
          complete_q[eng_done_id[e]] <= 1'b1;
        end
      end
      if (pop) begin
        live_q[pop_id] <= 1'b0;
        next_pop_q     <= next_pop_q + 1'b1;
      end
      if (fail_now && !u_cmd.ctl.aborting) begin
        fail_q <= 1'b1;
        if (!fail_q || age(fail_now_id, oldest_id) < age(fail_id_q, oldest_id)) begin
          fail_id_q <= fail_now_id;
        end
      end
    end
  end

  // the latest fence, until it retires
  logic fence_q;
  logic [CMD_ID_W-1:0] fence_id_q;
  logic fence_issue;
  logic engine_pending;

  assign fence_issue = issue && (issue_kind == KIND_FENCE);
  assign engine_pending = (live_q & engine_q & ~complete_q) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || finish) begin
      fence_q <= 1'b0;
    end else if (fence_issue) begin
      fence_q    <= 1'b1;
      fence_id_q <= push_id;
    end else if (pop && pop_id == fence_id_q) begin
      fence_q <= 1'b0;
    end
  end

  // descriptors newly offered to an engine, and the stop point one cycle late
  logic [ENGINES-1:0] held_offer_q;
  logic [ENGINES-1:0] new_offer;
  logic fail_late_q;
  logic [CMD_ID_W-1:0] fail_id_late_q;
  logic aborting_q;

  assign new_offer = eng_valid & ~held_offer_q;

  always_ff @(posedge clk) begin
    if (!rst_n || finish) begin
      held_offer_q <= '0;
      fail_late_q  <= 1'b0;
    end else begin
      held_offer_q <= eng_valid & ~eng_ready & {ENGINES{!eng_abort}};
      fail_late_q  <= fail_q;
    end
    fail_id_late_q <= fail_id_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborting_q <= 1'b0;
    end else begin
      aborting_q <= status.aborting;
    end
  end

  // abort and engine idle seen last cycle
  logic past_valid_q = 1'b0;
  logic eng_abort_q;
  logic engines_idle_q;

  always_ff @(posedge clk) begin
    past_valid_q   <= rst_n;
    eng_abort_q    <= eng_abort;
    engines_idle_q <= dma_idle && seq_idle;
  end

  // the abort ends only after both engines reported idle, a complete proof on its own
  always_comb begin
    if (ABORT_HOLD && rst_n && past_valid_q && eng_abort_q && !eng_abort) begin
      assert (engines_idle_q);
    end
  end

  // properties
  always_comb begin
    if (rst_n && !ABORT_HOLD) begin

      // an engine command enters the retirement queue as it is taken, into a free entry
      if (issue && issue_engine) begin
        assert (push);
      end
      if (push) begin
        assert (!live_q[push_id] || (pop && pop_id == push_id));
      end

      // one dispatch, to the engine of its kind
      for (int e = 0; e < ENGINES; e++) begin
        if (accept[e]) begin
          assert (live_q[eng_id[e]] && engine_q[eng_id[e]]);
          assert (target_q[eng_id[e]] == 2'(e));
          assert (!dispatched_q[eng_id[e]]);
        end
      end

      // retirement once, in ring order, after the engine completed
      if (pop) begin
        assert (live_q[pop_id]);
        assert (pop_id == next_pop_q);
        assert (slot_q[pop_id] == status.head);
        assert (!engine_q[pop_id] || (dispatched_q[pop_id] && complete_q[pop_id]));
      end

      // a fence waits for every earlier engine command, and an engine command behind a fence
      // for every record before it
      if (fence_issue) begin
        assert (!engine_pending);
      end
      if (issue && issue_engine && fence_q) begin
        assert (oldest_id == fence_id_q);
      end

      // nothing younger than a known failure is dispatched
      for (int e = 0; e < ENGINES; e++) begin
        if (STRICT_STOP && accept[e] && fail_q) begin
          assert (age(eng_id[e], oldest_id) < age(fail_id_q, oldest_id));
        end
        if (!STRICT_STOP && new_offer[e] && fail_late_q && !eng_abort) begin
          assert (age(eng_id[e], oldest_id) < age(fail_id_late_q, oldest_id));
        end
      end

      // after an abort or an error every slot up to the tail has retired
      if (finish) begin
        assert (status.head == tail);
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (pop && engine_q[pop_id] && target_q[pop_id] == 2'd0);
      cover (pop && engine_q[pop_id] && target_q[pop_id] == 2'd1);
      cover (pop && engine_q[pop_id] && target_q[pop_id] == 2'd2);
      cover (finish && aborting_q && status.head == tail && (live_q & dispatched_q) != '0);
      cover (finish && !aborting_q && fail_q && status.head == tail);
      cover (fail_q && (new_offer != '0) && !eng_abort);
      cover (fence_issue && live_q != '0);
      cover (issue && issue_engine && fence_q);
    end
  end

endmodule
