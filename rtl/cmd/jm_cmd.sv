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
    input  logic         seq_cmd_idle
);

  localparam int unsigned RQ_PTR_W = $clog2(RETIRE_DEPTH);
  localparam int unsigned RQ_COUNT_W = $clog2(RETIRE_DEPTH + 1);

  typedef enum logic [1:0] {
    ST_RUN = 2'd0,
    ST_DRAIN = 2'd1,
    ST_SWEEP = 2'd2,
    ST_FINISH = 2'd3
  } state_e;

  function automatic logic is_axi_cause(jm_cause_e cause);
    return (cause >= CAUSE_READ_SLVERR) && (cause <= CAUSE_RECORD_DECERR);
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
  jm_retire_t rq_head;
  logic rq_full;
  logic rq_push;
  jm_retire_t rq_push_entry;
  logic rq_pop;

  assign rq_head = rq_q[rq_rd_q];
  assign rq_full = (rq_count_q == RQ_COUNT_W'(RETIRE_DEPTH));

  // engine in flight
  logic engine_busy_q;
  logic [RQ_PTR_W-1:0] engine_index_q;
  logic done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // one engine command is in flight, so the returned slot is only checked
  jm_done_t done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take_done;
  logic dma_valid_q;
  jm_dma_desc_t dma_desc_q;
  logic mm_valid_q;
  jm_mm_desc_t mm_desc_q;
  logic pp_valid_q;
  jm_pp_desc_t pp_desc_q;

  assign done_valid = dma_cmd_done_valid || seq_cmd_done_valid || vpu_cmd_done_valid;
  assign done = dma_cmd_done_valid ? dma_cmd_done :
      (seq_cmd_done_valid ? seq_cmd_done : vpu_cmd_done);
  assign take_done = done_valid && engine_busy_q && (state_q == ST_RUN);

  // dispatch
  logic sig_busy_q;
  logic [SLOT_W-1:0] sig_slot_q;
  logic [TAG_W-1:0] sig_tag_q;
  logic all_retired;
  logic can_dispatch;
  logic start_dma;
  logic start_mm;
  logic start_pp;
  logic sem_add;
  logic int_command;
  logic sig_start;
  logic fail_dispatch;
  logic [31:0] wait_sem;

  assign all_retired = (rq_count_q == '0) && !sig_busy_q;
  assign can_dispatch = (state_q == ST_RUN) && !stop_q && !abort_req_q && dec_valid &&
      !rq_full && !sig_busy_q;
  assign wait_sem = sem_q[dec.sem];

  always_comb begin
    dec_ready = 1'b0;
    start_dma = 1'b0;
    start_mm = 1'b0;
    start_pp = 1'b0;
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
    if (can_dispatch) begin
      case (dec.kind)
        KIND_DMA: begin
          if (!engine_busy_q) begin
            dec_ready = 1'b1;
            start_dma = 1'b1;
            rq_push = 1'b1;
            rq_push_entry.pending = 1'b1;
          end
        end
        KIND_MM: begin
          if (!engine_busy_q) begin
            dec_ready = 1'b1;
            start_mm = 1'b1;
            rq_push = 1'b1;
            rq_push_entry.pending = 1'b1;
          end
        end
        KIND_PP: begin
          if (!engine_busy_q) begin
            dec_ready = 1'b1;
            start_pp = 1'b1;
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

    // a signal write completes while dispatch is held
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

  // record requests
  // only one record write is outstanding at a time, so a failed record never has a later
  // record behind it and a ring resumed at the head writes no second record for a command
  logic rec_busy_q;
  logic [SLOT_W-1:0] rec_slot_q;
  logic rec_issue;
  logic rec_done;
  logic rec_failed_entry;
  jm_status_e sweep_status;

  assign sweep_status = aborting_q ? STAT_ABORTED : STAT_CANCELLED;
  assign rec_done = rec_busy_q && wr_rsp_valid;
  assign rq_pop = rec_done && wr_rsp_ok && (state_q != ST_SWEEP);
  assign rec_failed_entry = (rq_head.status == STAT_FAILED);

  always_comb begin
    rec_issue = 1'b0;
    wr_req = '0;
    if (!rec_busy_q && !rec_error_q && wr_req_ready) begin
      if (state_q == ST_RUN && rq_count_q != '0 && !rq_head.pending) begin
        rec_issue = 1'b1;
        wr_req.record.slot = rq_head.slot;
        wr_req.record.tag = rq_head.tag;
        wr_req.record.status = rq_head.status;
        wr_req.record.cause = rq_head.cause;
      end else if (state_q == ST_SWEEP && head_q != sweep_end_q) begin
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
    if (take_done) begin
      rq_q[engine_index_q].pending <= 1'b0;
      rq_q[engine_index_q].status <= done.error ? STAT_FAILED : STAT_DONE;
      rq_q[engine_index_q].cause <= done.error ? done.cause : CAUSE_NONE;
      rq_q[engine_index_q].addr <= (done.error && is_axi_cause(done.cause)) ? done.addr : '0;
    end
  end

  // engine descriptors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_busy_q  <= 1'b0;
      engine_index_q <= '0;
      dma_valid_q    <= 1'b0;
      mm_valid_q     <= 1'b0;
      pp_valid_q     <= 1'b0;
    end else begin
      if (cmd_dma_desc_ready) begin
        dma_valid_q <= 1'b0;
      end
      if (cmd_seq_mm_ready) begin
        mm_valid_q <= 1'b0;
      end
      if (cmd_vpu_pp_ready) begin
        pp_valid_q <= 1'b0;
      end
      if (take_done) begin
        engine_busy_q <= 1'b0;
      end
      if (start_dma || start_mm || start_pp) begin
        engine_busy_q  <= 1'b1;
        engine_index_q <= rq_wr_q;
        dma_valid_q    <= start_dma;
        mm_valid_q     <= start_mm;
        pp_valid_q     <= start_pp;
      end
      if (state_q != ST_RUN || abort_req_q) begin
        dma_valid_q <= 1'b0;
        mm_valid_q  <= 1'b0;
        pp_valid_q  <= 1'b0;
      end
      if (state_q == ST_FINISH) begin
        engine_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_dma) begin
      dma_desc_q <= dec.dma;
    end
    if (start_mm) begin
      mm_desc_q <= dec.mm;
    end
    if (start_pp) begin
      pp_desc_q <= dec.pp;
    end
  end

  assign cmd_dma_desc_valid = dma_valid_q;
  assign cmd_dma_desc = dma_desc_q;
  assign cmd_seq_mm_valid = mm_valid_q;
  assign cmd_seq_mm = mm_desc_q;
  assign cmd_vpu_pp_valid = pp_valid_q;
  assign cmd_vpu_pp = pp_desc_q;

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
  logic stop_event;
  logic drained;
  logic eng_abort_q;
  logic enter_drain;

  assign stop_event = fail_dispatch || (take_done && done.error) ||
      (sig_busy_q && wr_rsp_valid && !wr_rsp_ok);
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_RUN: begin
        if ((rec_done && !wr_rsp_ok) || (abort_req_q && !aborting_q) ||
            (rec_done && rec_failed_entry && !aborting_q && !abort_req_q)) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (drained) begin
          state_d = rec_error_q ? ST_FINISH : ST_SWEEP;
        end
      end
      ST_SWEEP: begin
        if ((head_q == sweep_end_q && !rec_busy_q) || (rec_done && !wr_rsp_ok)) begin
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
      !rec_busy_q && !sig_busy_q;
  assign cmd_eng_abort = eng_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_RUN;
      halted_q     <= 1'b0;
      aborting_q   <= 1'b0;
      abort_req_q  <= 1'b0;
      stop_q       <= 1'b0;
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
      rec_busy_q   <= 1'b0;
      rec_slot_q   <= '0;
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

      // first failure stops dispatch and fixes the cancel range
      if (stop_event && !stop_q && !aborting_q) begin
        stop_q      <= 1'b1;
        sweep_end_q <= ctrl.tail;
      end

      // record writes
      if (rec_issue) begin
        rec_busy_q <= 1'b1;
        rec_slot_q <= wr_req.record.slot;
      end
      if (rec_done) begin
        rec_busy_q <= 1'b0;
        if (wr_rsp_ok) begin
          head_q    <= (rec_slot_q + 1'b1) & ring_mask;
          retired_q <= retired_q + 1'b1;
          if (state_q == ST_RUN && rec_failed_entry && !aborting_q && !abort_req_q) begin
            perr_valid_q <= 1'b1;
            perr_cause_q <= rq_head.cause;
            perr_index_q <= rq_head.slot;
            perr_addr_q  <= rq_head.addr;
          end
        end else begin
          rec_error_q  <= 1'b1;
          perr_valid_q <= 1'b1;
          perr_cause_q <= wr_rsp_resp[0] ? CAUSE_RECORD_DECERR : CAUSE_RECORD_SLVERR;
          perr_index_q <= rec_slot_q;
          perr_addr_q  <= wr_rsp_addr;
        end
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
