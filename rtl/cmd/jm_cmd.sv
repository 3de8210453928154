module jm_cmd
  import jm_pkg::*;
  import jm_cmd_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  jm_regs_cmd_t regs_cmd_ctrl,
    output jm_cmd_regs_t cmd_regs_status,

    // command fetch
    output logic                   cmd_axi_ar_valid,
    input  logic                   cmd_axi_ar_ready,
    output jm_axi_addr_t           cmd_axi_ar,
    input  logic                   axi_cmd_r_valid,
    output logic                   axi_cmd_r_ready,
    input  jm_cfg#(BUILD)::axi_r_t axi_cmd_r,

    // records and signal writes
    output logic                   cmd_axi_aw_valid,
    input  logic                   cmd_axi_aw_ready,
    output jm_axi_addr_t           cmd_axi_aw,
    output logic                   cmd_axi_w_valid,
    input  logic                   cmd_axi_w_ready,
    output jm_cfg#(BUILD)::axi_w_t cmd_axi_w,
    input  logic                   axi_cmd_b_valid,
    output logic                   axi_cmd_b_ready,
    input  jm_axi_b_t              axi_cmd_b,

    // engines
    output logic         cmd_dma_desc_valid,
    input  logic         cmd_dma_desc_ready,
    output jm_dma_desc_t cmd_dma_desc,
    input  logic         dma_cmd_done_valid,
    input  jm_done_t     dma_cmd_done,
    output logic         cmd_seq_mm_valid,
    input  logic         cmd_seq_mm_ready,
    output jm_mm_desc_t  cmd_seq_mm,
    input  logic         seq_cmd_done_valid,
    input  jm_done_t     seq_cmd_done,
    output logic         cmd_vpu_pp_valid,
    input  logic         cmd_vpu_pp_ready,
    output jm_pp_desc_t  cmd_vpu_pp,
    input  logic         vpu_cmd_done_valid,
    input  jm_done_t     vpu_cmd_done,
    output logic         cmd_eng_abort,
    input  logic         dma_cmd_idle,
    input  logic         seq_cmd_idle,

    // region scoreboard
    output logic                                  cmd_sb_reg_valid,
    input  logic                                  sb_cmd_reg_ready,
    output logic [    CMD_ID_W-1:0]               cmd_sb_reg_id,
    output logic [    REGION_W-1:0]               cmd_sb_reg_region,
    output logic                                  cmd_sb_reg_used,
    output logic                                  cmd_sb_reg_write,
    output logic [ SPAD_ADDR_W-1:0]               cmd_sb_reg_base,
    output logic [   SPAD_ADDR_W:0]               cmd_sb_reg_end,
    output logic                                  cmd_sb_reg_last,
    output logic                                  cmd_sb_oldest_valid,
    output logic [    CMD_ID_W-1:0]               cmd_sb_oldest_id,
    output logic [ SB_RELEASES-1:0]               cmd_sb_release_valid,
    output logic [ SB_RELEASES-1:0][CMD_ID_W-1:0] cmd_sb_release_id,
    output logic                                  cmd_sb_flush_valid,
    output logic [RETIRE_DEPTH-1:0]               cmd_sb_flush_ids,
    input  logic [RETIRE_DEPTH-1:0]               sb_cmd_granted,
    input  logic                                  sb_cmd_idle
);

  localparam int unsigned RQ_PTR_W = CMD_ID_W;
  localparam int unsigned RQ_COUNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam int unsigned REC_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned ENGINES = 3;
  localparam int unsigned ENGINE_DMA = 0;
  localparam int unsigned ENGINE_MM = 1;
  localparam int unsigned ENGINE_PP = 2;

  typedef enum logic [1:0] {
    ST_RUN = 2'd0,
    ST_DRAIN = 2'd1,
    ST_SWEEP = 2'd2,
    ST_FINISH = 2'd3
  } state_e;

  function automatic logic is_axi_cause(jm_cause_e cause);
    return (cause >= CAUSE_READ_SLVERR) && (cause <= CAUSE_RECORD_DECERR);
  endfunction

  function automatic logic [1:0] engine_of(jm_cmd_kind_e kind);
    case (kind)
      KIND_MM: return 2'd1;
      KIND_PP: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  // age in the retirement queue, 0 for the oldest entry
  function automatic logic [RQ_PTR_W-1:0] age(logic [RQ_PTR_W-1:0] id, logic [RQ_PTR_W-1:0] oldest);
    return id - oldest;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // the tail is read as a level, its write strobe is not needed
  jm_regs_cmd_t ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W-1:0] ring_mask;

  assign ctrl = regs_cmd_ctrl;
  assign ring_mask = SLOT_W'((32'd1 << ctrl.ring_log2) - 32'd1);

  // control state
  state_e state_q;
  state_e state_d;
  logic halted_q;
  logic aborting_q;
  logic abort_req_q;
  logic stop_q;
  logic rec_error_q;
  logic enable_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] sweep_end_q;
  logic [31:0] retired_q;
  logic perr_valid_q;
  jm_cause_e perr_cause_q;
  logic [SLOT_W-1:0] perr_index_q;
  logic [AXI_ADDR_W-1:0] perr_addr_q;
  jm_cause_e err_cause_q;
  logic [SLOT_W-1:0] err_index_q;
  logic [AXI_ADDR_W-1:0] err_addr_q;
  logic [INT_W-1:0] int_set_q;
  logic [SEM_COUNT-1:0][31:0] sem_q;
  logic eng_abort_q;
  logic busy;

  // fetch and decode
  logic fetch_run;
  logic restart;
  logic [SLOT_W-1:0] restart_slot;
  logic fetch_valid;
  logic fetch_ready;
  jm_cmd_raw_t fetch_cmd;
  logic [SLOT_W-1:0] fetch_slot;
  logic fetch_outstanding;
  logic dec_valid;
  logic dec_ready;
  jm_cmd_dec_t dec;
  logic take_clear;

  assign fetch_run  = ctrl.enable && !halted_q && (state_q == ST_RUN) && !stop_q && !abort_req_q;
  assign take_clear = ctrl.clear_error && halted_q && (state_q == ST_RUN);

  always_comb begin
    restart = 1'b0;
    restart_slot = head_q;
    if (state_q == ST_FINISH || take_clear || (ctrl.enable && !enable_q && !busy)) begin
      restart = 1'b1;
    end else if (ctrl.head_we) begin
      restart = 1'b1;
      restart_slot = ctrl.head;
    end
  end

  jm_cmd_fetch #(
      .BUILD(BUILD)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (fetch_run),
      .restart          (restart),
      .restart_slot     (restart_slot),
      .ring_base        (ctrl.ring_base),
      .ring_mask        (ring_mask),
      .tail             (ctrl.tail),
      .cmd_axi_ar_valid (cmd_axi_ar_valid),
      .cmd_axi_ar_ready (cmd_axi_ar_ready),
      .cmd_axi_ar       (cmd_axi_ar),
      .axi_cmd_r_valid  (axi_cmd_r_valid),
      .axi_cmd_r_ready  (axi_cmd_r_ready),
      .axi_cmd_r        (axi_cmd_r),
      .fetch_valid      (fetch_valid),
      .fetch_ready      (fetch_ready),
      .fetch_cmd        (fetch_cmd),
      .fetch_slot       (fetch_slot),
      .fetch_outstanding(fetch_outstanding)
  );

  jm_cmd_decode #(
      .BUILD(BUILD)
  ) u_decode (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (restart),
      .in_valid (fetch_valid),
      .in_ready (fetch_ready),
      .in_cmd   (fetch_cmd),
      .out_valid(dec_valid),
      .out_ready(dec_ready),
      .out_cmd  (dec)
  );

  // record and signal writer
  logic wr_req_valid;
  logic wr_req_ready;
  jm_cmd_wr_req_t wr_req;
  logic wr_rsp_valid;
  logic [1:0] wr_rsp_resp;
  logic [AXI_ADDR_W-1:0] wr_rsp_addr;
  logic wr_busy;
  logic wr_rsp_ok;

  jm_cmd_write #(
      .BUILD(BUILD)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .cq_base         (ctrl.cq_base),
      .req_valid       (wr_req_valid),
      .req_ready       (wr_req_ready),
      .req             (wr_req),
      .rsp_valid       (wr_rsp_valid),
      .rsp_resp        (wr_rsp_resp),
      .rsp_addr        (wr_rsp_addr),
      .busy            (wr_busy),
      .cmd_axi_aw_valid(cmd_axi_aw_valid),
      .cmd_axi_aw_ready(cmd_axi_aw_ready),
      .cmd_axi_aw      (cmd_axi_aw),
      .cmd_axi_w_valid (cmd_axi_w_valid),
      .cmd_axi_w_ready (cmd_axi_w_ready),
      .cmd_axi_w       (cmd_axi_w),
      .axi_cmd_b_valid (axi_cmd_b_valid),
      .axi_cmd_b_ready (axi_cmd_b_ready),
      .axi_cmd_b       (axi_cmd_b)
  );

  assign wr_rsp_ok = (wr_rsp_resp == AXI_RESP_OKAY) || (wr_rsp_resp == AXI_RESP_EXOKAY);

  // retirement queue, entries in ring order
  jm_retire_t rq_q[RETIRE_DEPTH];
  logic [RQ_PTR_W-1:0] rq_wr_q;
  logic [RQ_PTR_W-1:0] rq_rd_q;
  logic [RQ_COUNT_W-1:0] rq_count_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the head entry is read for its error fields only
  jm_retire_t rq_head;
  jm_retire_t rec_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rq_full;
  logic rq_push;
  jm_retire_t rq_push_entry;
  logic rq_pop;

  assign rq_head = rq_q[rq_rd_q];
  assign rq_full = (rq_count_q == RQ_COUNT_W'(RETIRE_DEPTH));

  // engine completions
  logic [ENGINES-1:0] done_valid;
  jm_done_t [ENGINES-1:0] done;

  assign done[ENGINE_DMA] = dma_cmd_done;
  assign done[ENGINE_MM] = seq_cmd_done;
  assign done[ENGINE_PP] = vpu_cmd_done;
  assign done_valid = {vpu_cmd_done_valid, seq_cmd_done_valid, dma_cmd_done_valid} &
      {ENGINES{state_q == ST_RUN}};

  // issue in ring order
  logic sig_busy_q;
  logic [SLOT_W-1:0] sig_slot_q;
  logic [TAG_W-1:0] sig_tag_q;
  logic all_retired;
  logic can_issue;
  logic ranges_ready;
  logic ranges_valid;
  logic [ENGINES-1:0] queue_push;
  logic [ENGINES-1:0] queue_push_ready;
  logic sem_add;
  logic int_command;
  logic sig_start;
  logic fail_dispatch;
  logic [31:0] wait_sem;
  jm_dma_desc_t dma_push_desc;
  jm_mm_desc_t mm_push_desc;
  jm_pp_desc_t pp_push_desc;

  assign all_retired = (rq_count_q == '0) && !sig_busy_q;
  assign can_issue = (state_q == ST_RUN) && !stop_q && !abort_req_q && dec_valid && !rq_full &&
      !sig_busy_q;
  assign wait_sem = sem_q[dec.sem];

  always_comb begin
    dma_push_desc = dec.dma;
    dma_push_desc.job.id = rq_wr_q;
    mm_push_desc = dec.mm;
    mm_push_desc.job.id = rq_wr_q;
    pp_push_desc = dec.pp;
    pp_push_desc.job.id = rq_wr_q;
  end

  always_comb begin
    dec_ready = 1'b0;
    queue_push = '0;
    ranges_valid = 1'b0;
    sem_add = 1'b0;
    int_command = 1'b0;
    sig_start = 1'b0;
    fail_dispatch = 1'b0;
    rq_push = 1'b0;
    rq_push_entry = '{
        pending: 1'b0,
        slot: dec.slot,
        tag: dec.tag,
        status: STAT_DONE,
        cause: CAUSE_NONE,
        addr: '0
    };
    if (can_issue) begin
      case (dec.kind)
        KIND_DMA, KIND_MM, KIND_PP: begin
          if (ranges_ready && queue_push_ready[engine_of(dec.kind)]) begin
            dec_ready = 1'b1;
            queue_push[engine_of(dec.kind)] = 1'b1;
            ranges_valid = 1'b1;
            rq_push = 1'b1;
            rq_push_entry.pending = 1'b1;
          end
        end
        KIND_WAIT: begin
          if (wait_sem >= dec.value) begin
            dec_ready = 1'b1;
            rq_push   = 1'b1;
          end
        end
        KIND_SIGNAL: begin
          if (all_retired && (!dec.mem_write || wr_req_ready)) begin
            dec_ready = 1'b1;
            sem_add   = !dec.mem_write;
            sig_start = dec.mem_write;
            rq_push   = !dec.mem_write;
          end
        end
        KIND_FENCE: begin
          if (all_retired) begin
            dec_ready = 1'b1;
            rq_push   = 1'b1;
          end
        end
        KIND_INTERRUPT: begin
          if (all_retired) begin
            dec_ready   = 1'b1;
            int_command = 1'b1;
            rq_push     = 1'b1;
          end
        end
        default: begin
          dec_ready = 1'b1;
          fail_dispatch = 1'b1;
          rq_push = 1'b1;
          rq_push_entry.status = STAT_FAILED;
          rq_push_entry.cause = dec.cause;
          rq_push_entry.addr = dec.err_addr;
        end
      endcase
    end

    // a signal write completes while issue is held
    if (sig_busy_q && wr_rsp_valid) begin
      rq_push = 1'b1;
      rq_push_entry.slot = sig_slot_q;
      rq_push_entry.tag = sig_tag_q;
      rq_push_entry.pending = 1'b0;
      if (!wr_rsp_ok) begin
        rq_push_entry.status = STAT_FAILED;
        rq_push_entry.cause  = wr_rsp_resp[0] ? CAUSE_WRITE_DECERR : CAUSE_WRITE_SLVERR;
        rq_push_entry.addr   = wr_rsp_addr;
      end
    end
  end

  // scoreboard registration
  jm_cmd_ranges u_ranges (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (eng_abort_q),
      .in_valid         (ranges_valid),
      .in_ready         (ranges_ready),
      .in_id            (rq_wr_q),
      .in_ranges        (dec.ranges),
      .cmd_sb_reg_valid (cmd_sb_reg_valid),
      .sb_cmd_reg_ready (sb_cmd_reg_ready),
      .cmd_sb_reg_id    (cmd_sb_reg_id),
      .cmd_sb_reg_region(cmd_sb_reg_region),
      .cmd_sb_reg_used  (cmd_sb_reg_used),
      .cmd_sb_reg_write (cmd_sb_reg_write),
      .cmd_sb_reg_base  (cmd_sb_reg_base),
      .cmd_sb_reg_end   (cmd_sb_reg_end),
      .cmd_sb_reg_last  (cmd_sb_reg_last)
  );

  // stop point, the oldest failing command
  logic stop_event;
  logic [RQ_PTR_W-1:0] stop_event_id;
  logic [RQ_PTR_W-1:0] stop_id_q;
  logic sig_failed;

  assign sig_failed = sig_busy_q && wr_rsp_valid && !wr_rsp_ok;

  always_comb begin
    stop_event = fail_dispatch || sig_failed;
    stop_event_id = rq_wr_q;
    for (int e = 0; e < ENGINES; e++) begin
      if (done_valid[e] && done[e].error && (!stop_event || age(
              done[e].job.id, rq_rd_q
          ) < age(
              stop_event_id, rq_rd_q
          ))) begin
        stop_event = 1'b1;
        stop_event_id = done[e].job.id;
      end
    end
  end

  // engine queues, each head enters its engine once granted and older than the stop point
  logic dispatch_run;
  logic [ENGINES-1:0][CMD_ID_W-1:0] queue_head_id;
  logic [ENGINES-1:0] queue_allowed;

  assign dispatch_run = (state_q == ST_RUN) && !abort_req_q && !eng_abort_q;

  logic [ENGINES-1:0][CMD_ID_W-1:0] queue_out_id;
  logic [ENGINES-1:0] queue_out_allowed;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      queue_allowed[e] = dispatch_run &&
          (!stop_q || age(queue_head_id[e], rq_rd_q) < age(stop_id_q, rq_rd_q));
      queue_out_allowed[e] = !stop_q || age(queue_out_id[e], rq_rd_q) < age(stop_id_q, rq_rd_q);
    end
  end

  jm_cmd_queue #(
      .desc_t(jm_dma_desc_t),
      .DEPTH (DMA_QUEUE_DEPTH)
  ) u_dma_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (eng_abort_q),
      .push_valid  (queue_push[ENGINE_DMA]),
      .push_ready  (queue_push_ready[ENGINE_DMA]),
      .push_desc   (dma_push_desc),
      .head_id     (queue_head_id[ENGINE_DMA]),
      .head_allowed(queue_allowed[ENGINE_DMA]),
      .granted     (sb_cmd_granted),
      .out_id      (queue_out_id[ENGINE_DMA]),
      .out_allowed (queue_out_allowed[ENGINE_DMA]),
      .eng_valid   (cmd_dma_desc_valid),
      .eng_ready   (cmd_dma_desc_ready),
      .eng_desc    (cmd_dma_desc)
  );

  jm_cmd_queue #(
      .desc_t(jm_mm_desc_t),
      .DEPTH (MM_QUEUE_DEPTH)
  ) u_mm_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (eng_abort_q),
      .push_valid  (queue_push[ENGINE_MM]),
      .push_ready  (queue_push_ready[ENGINE_MM]),
      .push_desc   (mm_push_desc),
      .head_id     (queue_head_id[ENGINE_MM]),
      .head_allowed(queue_allowed[ENGINE_MM]),
      .granted     (sb_cmd_granted),
      .out_id      (queue_out_id[ENGINE_MM]),
      .out_allowed (queue_out_allowed[ENGINE_MM]),
      .eng_valid   (cmd_seq_mm_valid),
      .eng_ready   (cmd_seq_mm_ready),
      .eng_desc    (cmd_seq_mm)
  );

  jm_cmd_queue #(
      .desc_t(jm_pp_desc_t),
      .DEPTH (PP_QUEUE_DEPTH)
  ) u_pp_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (eng_abort_q),
      .push_valid  (queue_push[ENGINE_PP]),
      .push_ready  (queue_push_ready[ENGINE_PP]),
      .push_desc   (pp_push_desc),
      .head_id     (queue_head_id[ENGINE_PP]),
      .head_allowed(queue_allowed[ENGINE_PP]),
      .granted     (sb_cmd_granted),
      .out_id      (queue_out_id[ENGINE_PP]),
      .out_allowed (queue_out_allowed[ENGINE_PP]),
      .eng_valid   (cmd_vpu_pp_valid),
      .eng_ready   (cmd_vpu_pp_ready),
      .eng_desc    (cmd_vpu_pp)
  );

  // releases at completion and the flush, all from flops because the scoreboard's
  // registration ready depends on them in the same cycle
  logic [ENGINES-1:0] release_valid_q;
  logic [ENGINES-1:0][CMD_ID_W-1:0] release_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= '0;
      release_id_q <= '0;
    end else begin
      release_valid_q <= done_valid;
      for (int e = 0; e < ENGINES; e++) begin
        if (done_valid[e]) begin
          release_id_q[e] <= done[e].job.id;
        end
      end
    end
  end

  assign cmd_sb_release_valid = release_valid_q;
  assign cmd_sb_release_id = release_id_q;
  assign cmd_sb_flush_valid = eng_abort_q;
  assign cmd_sb_flush_ids = '1;
  assign cmd_sb_oldest_valid = (rq_count_q != '0);
  assign cmd_sb_oldest_id = rq_rd_q;

  // record requests, up to RECORD_DEPTH in flight in ring order
  logic [REC_COUNT_W-1:0] rec_count_q;
  logic rec_hold_q;
  logic [RQ_PTR_W-1:0] rec_ptr;
  logic rec_issue;
  logic rec_done;
  logic rec_accept;
  logic rec_failed_entry;
  jm_status_e sweep_status;

  assign rec_ptr = rq_rd_q + RQ_PTR_W'(rec_count_q);
  assign rec_entry = rq_q[rec_ptr];
  assign sweep_status = aborting_q ? STAT_ABORTED : STAT_CANCELLED;
  assign rec_done = (rec_count_q != '0) && wr_rsp_valid;

  // responses after a failed record write are dropped, so the head stops at the failed slot
  assign rec_accept = rec_done && wr_rsp_ok && !rec_error_q;
  assign rq_pop = rec_accept && (state_q != ST_SWEEP);
  assign rec_failed_entry = (rq_head.status == STAT_FAILED);

  always_comb begin
    rec_issue = 1'b0;
    wr_req = '0;
    if (!rec_error_q && wr_req_ready) begin
      if (state_q == ST_RUN && !rec_hold_q && RQ_COUNT_W'(rec_count_q) < rq_count_q &&
          !rec_entry.pending) begin
        rec_issue = 1'b1;
        wr_req.record.slot = rec_entry.slot;
        wr_req.record.tag = rec_entry.tag;
        wr_req.record.status = rec_entry.status;
        wr_req.record.cause = rec_entry.cause;
      end else if (state_q == ST_SWEEP && rec_count_q == '0 && head_q != sweep_end_q) begin
        rec_issue = 1'b1;
        wr_req.record.slot = head_q;
        wr_req.record.tag = '0;
        wr_req.record.status = sweep_status;
        wr_req.record.cause = CAUSE_NONE;
      end
    end
    if (sig_start) begin
      wr_req.signal   = 1'b1;
      wr_req.mem_addr = dec.mem_addr;
      wr_req.value    = dec.value;
    end
  end

  assign wr_req_valid = rec_issue || sig_start;

  // retirement queue update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_wr_q    <= '0;
      rq_rd_q    <= '0;
      rq_count_q <= '0;
    end else if (state_q == ST_FINISH) begin
      rq_wr_q    <= '0;
      rq_rd_q    <= '0;
      rq_count_q <= '0;
    end else begin
      if (rq_push) begin
        rq_wr_q <= rq_wr_q + 1'b1;
      end
      if (rq_pop) begin
        rq_rd_q <= rq_rd_q + 1'b1;
      end
      if (rq_push != rq_pop) begin
        rq_count_q <= rq_push ? rq_count_q + 1'b1 : rq_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rq_push) begin
      rq_q[rq_wr_q] <= rq_push_entry;
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (done_valid[e]) begin
        rq_q[done[e].job.id].pending <= 1'b0;
        rq_q[done[e].job.id].status <= done[e].error ? STAT_FAILED : STAT_DONE;
        rq_q[done[e].job.id].cause <= done[e].error ? done[e].cause : CAUSE_NONE;
        rq_q[done[e].job.id].addr <= (done[e].error && is_axi_cause(
            done[e].cause
        )) ? done[e].addr : '0;
      end
    end
  end

  // semaphores, a register write and a signal add in one cycle both count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sem_q <= '0;
    end else begin
      for (int i = 0; i < SEM_COUNT; i++) begin
        if (sem_add && dec.sem == SEM_IDX_W'(i)) begin
          sem_q[i] <= ((ctrl.sem_we && ctrl.sem_idx == SEM_IDX_W'(i)) ?
              ctrl.sem_wdata : sem_q[i]) + dec.value;
        end else if (ctrl.sem_we && ctrl.sem_idx == SEM_IDX_W'(i)) begin
          sem_q[i] <= ctrl.sem_wdata;
        end
      end
    end
  end

  // drain, sweep and halt
  logic drained;
  logic enter_drain;
  logic rec_failed;

  assign rec_failed = rec_done && !wr_rsp_ok && !rec_error_q;

  // an error drains only once its FAILED record is written, so every older command has
  // retired with its engines still running
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_RUN: begin
        if (rec_failed || (abort_req_q && !aborting_q) ||
            (rec_accept && rec_failed_entry && !aborting_q && !abort_req_q)) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (drained) begin
          state_d = rec_error_q ? ST_FINISH : ST_SWEEP;
        end
      end
      ST_SWEEP: begin
        if ((head_q == sweep_end_q && rec_count_q == '0) || rec_failed) begin
          state_d = ST_FINISH;
        end
      end
      default: state_d = ST_RUN;
    endcase
  end

  // the abort is held for at least one cycle so a dropped descriptor is never seen as a
  // broken handshake, then until both engines report idle
  assign enter_drain = (state_q != ST_DRAIN) && (state_d == ST_DRAIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_abort_q <= 1'b0;
    end else if (enter_drain) begin
      eng_abort_q <= 1'b1;
    end else if (dma_cmd_idle && seq_cmd_idle) begin
      eng_abort_q <= 1'b0;
    end
  end

  assign drained = !eng_abort_q && dma_cmd_idle && seq_cmd_idle && !fetch_outstanding && !wr_busy &&
      (rec_count_q == '0) && !sig_busy_q && sb_cmd_idle;
  assign cmd_eng_abort = eng_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_RUN;
      halted_q     <= 1'b0;
      aborting_q   <= 1'b0;
      abort_req_q  <= 1'b0;
      stop_q       <= 1'b0;
      stop_id_q    <= '0;
      rec_error_q  <= 1'b0;
      enable_q     <= 1'b0;
      head_q       <= '0;
      sweep_end_q  <= '0;
      retired_q    <= '0;
      perr_valid_q <= 1'b0;
      perr_cause_q <= CAUSE_NONE;
      perr_index_q <= '0;
      perr_addr_q  <= '0;
      err_cause_q  <= CAUSE_NONE;
      err_index_q  <= '0;
      err_addr_q   <= '0;
      int_set_q    <= '0;
      sig_busy_q   <= 1'b0;
      sig_slot_q   <= '0;
      sig_tag_q    <= '0;
      rec_count_q  <= '0;
      rec_hold_q   <= 1'b0;
    end else begin
      enable_q  <= ctrl.enable;
      int_set_q <= '0;

      if (int_command) begin
        int_set_q[{1'b0, dec.vector}] <= 1'b1;
      end

      if (ctrl.head_we) begin
        head_q <= ctrl.head;
      end

      // signal write
      if (sig_start) begin
        sig_busy_q <= 1'b1;
        sig_slot_q <= dec.slot;
        sig_tag_q  <= dec.tag;
      end else if (sig_busy_q && wr_rsp_valid) begin
        sig_busy_q <= 1'b0;
      end

      // the first failure fixes the cancel range, an older one moves the stop point
      if (stop_event && !aborting_q) begin
        stop_q <= 1'b1;
        if (!stop_q) begin
          sweep_end_q <= ctrl.tail;
        end
        if (!stop_q || age(stop_event_id, rq_rd_q) < age(stop_id_q, rq_rd_q)) begin
          stop_id_q <= stop_event_id;
        end
      end

      // record writes
      if (rec_issue != rec_done) begin
        rec_count_q <= rec_issue ? rec_count_q + 1'b1 : rec_count_q - 1'b1;
      end
      if (rec_issue && state_q == ST_RUN && rec_entry.status == STAT_FAILED) begin
        rec_hold_q <= 1'b1;
      end
      if (rec_accept) begin
        head_q    <= (head_q + 1'b1) & ring_mask;
        retired_q <= retired_q + 1'b1;
        if (state_q == ST_RUN && rec_failed_entry && !aborting_q && !abort_req_q) begin
          perr_valid_q <= 1'b1;
          perr_cause_q <= rq_head.cause;
          perr_index_q <= rq_head.slot;
          perr_addr_q  <= rq_head.addr;
        end
      end
      if (rec_failed) begin
        rec_error_q  <= 1'b1;
        perr_valid_q <= 1'b1;
        perr_cause_q <= wr_rsp_resp[0] ? CAUSE_RECORD_DECERR : CAUSE_RECORD_SLVERR;
        perr_index_q <= head_q;
        perr_addr_q  <= wr_rsp_addr;
      end

      // abort request, taken outside the finish cycle
      if (ctrl.abort) begin
        abort_req_q <= 1'b1;
      end
      if (abort_req_q && state_q != ST_FINISH) begin
        abort_req_q <= 1'b0;
        if (!aborting_q) begin
          aborting_q  <= 1'b1;
          sweep_end_q <= ctrl.tail;
        end
      end

      state_q <= state_d;
      if (state_q == ST_FINISH) begin
        stop_q       <= 1'b0;
        aborting_q   <= 1'b0;
        perr_valid_q <= 1'b0;
        rec_hold_q   <= 1'b0;
        if (aborting_q) begin
          int_set_q[INT_ABORT_BIT] <= 1'b1;
        end
        if (perr_valid_q && (!aborting_q || rec_error_q)) begin
          halted_q                 <= 1'b1;
          err_cause_q              <= perr_cause_q;
          err_index_q              <= perr_index_q;
          err_addr_q               <= is_axi_cause(perr_cause_q) ? perr_addr_q : '0;
          int_set_q[INT_ERROR_BIT] <= 1'b1;
        end
      end

      if (take_clear) begin
        halted_q    <= 1'b0;
        rec_error_q <= 1'b0;
        err_cause_q <= CAUSE_NONE;
        err_index_q <= '0;
        err_addr_q  <= '0;
      end
    end
  end

  // status
  assign busy = (fetch_slot != head_q) || fetch_outstanding || wr_busy || sig_busy_q ||
      (state_q != ST_RUN) || aborting_q || abort_req_q;

  always_comb begin
    cmd_regs_status.busy      = busy;
    cmd_regs_status.halted    = halted_q;
    cmd_regs_status.aborting  = aborting_q || abort_req_q;
    cmd_regs_status.head      = head_q;
    cmd_regs_status.retired   = retired_q;
    cmd_regs_status.err_cause = err_cause_q;
    cmd_regs_status.err_index = err_index_q;
    cmd_regs_status.err_addr  = err_addr_q;
    cmd_regs_status.int_set   = int_set_q;
    cmd_regs_status.sem       = sem_q;
  end

endmodule
