module jm_cmd_control
  import jm_pkg::*;
  import jm_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  jm_regs_cmd_t              regs_cmd_ctrl,
    input  logic         [SLOT_W-1:0] ring_mask,
    output jm_cmd_regs_t              cmd_regs_status,
    output jm_cmd_ctl_t               ctl,

    // fetch
    output logic              fetch_run,
    output logic              restart,
    output logic [SLOT_W-1:0] restart_slot,
    input  logic [SLOT_W-1:0] fetch_slot,
    input  logic              fetch_outstanding,

    // issue
    input  logic                       fail_dispatch,
    input  logic                       sem_add,
    input  logic [SEM_IDX_W-1:0]       sem_idx,
    input  logic [         31:0]       sem_value,
    output logic [SEM_COUNT-1:0][31:0] sem,
    input  logic                       int_command,
    input  logic [          2:0]       int_vector,
    input  logic                       sig_busy,
    input  logic                       sig_failed,

    // completions and records
    input logic       [CMD_ENGINES-1:0] done_valid,
    input jm_done_t   [CMD_ENGINES-1:0] done,
    input logic       [   CMD_ID_W-1:0] rq_wr,
    input logic       [   CMD_ID_W-1:0] rq_rd,
    /* verilator lint_off UNUSEDSIGNAL */
    // the head entry is read for its error fields only
    input jm_retire_t                   rq_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [REC_COUNT_W-1:0] rec_count,
    input logic                         rec_accept,
    input logic                         rec_failed,
    input logic                         wr_rsp_decerr,
    input logic       [ AXI_ADDR_W-1:0] wr_rsp_addr,
    input logic                         wr_busy,
    input logic                         wr_signal_queued,

    // engines and scoreboard
    output logic cmd_eng_abort,
    input  logic dma_cmd_idle,
    input  logic seq_cmd_idle,
    input  logic sb_cmd_idle
);

  function automatic logic is_axi_cause(jm_cause_e cause);
    return (cause >= CAUSE_READ_SLVERR) && (cause <= CAUSE_RECORD_DECERR);
  endfunction

  // age in the retirement queue, 0 for the oldest entry
  function automatic logic [CMD_ID_W-1:0] age(logic [CMD_ID_W-1:0] id, logic [CMD_ID_W-1:0] oldest);
    return id - oldest;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // the tail is read as a level, its write strobe is not needed
  jm_regs_cmd_t ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl = regs_cmd_ctrl;

  // control state
  jm_cmd_state_e state_q;
  jm_cmd_state_e state_d;
  logic halted_q;
  logic aborting_q;
  logic abort_req_q;
  logic stop_q;
  logic [CMD_ID_W-1:0] stop_id_q;
  logic rec_error_q;
  logic rec_stop_q;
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
  logic take_clear;
  logic abort_next;

  assign fetch_run = ctrl.enable && !halted_q && (state_q == CMD_RUN) && !stop_q && !abort_req_q &&
      !ctrl.issue_hold;
  assign take_clear = ctrl.clear_error && halted_q;
  assign abort_next = abort_req_q || ctrl.abort;

  always_comb begin
    restart = 1'b0;
    restart_slot = head_q;
    if (state_q == CMD_FINISH || (take_clear && state_q == CMD_RUN) ||
        (ctrl.enable && !enable_q && !busy)) begin
      restart = 1'b1;
    end else if (ctrl.head_we) begin
      restart = 1'b1;
      restart_slot = ctrl.head;
    end
  end

  // stop point, the oldest failing command
  // Every candidate's age is compared with every other one in parallel, so that a late
  // completion port does not pass a chain of comparisons. Equal ages are the same id.
  localparam int unsigned STOP_CANDIDATES = CMD_ENGINES + 2;
  localparam int unsigned STOP_HELD = STOP_CANDIDATES - 1;

  logic stop_event;
  logic [STOP_CANDIDATES-1:0] stop_valid;
  logic [STOP_CANDIDATES-1:0][CMD_ID_W-1:0] stop_candidate_id;
  logic [STOP_CANDIDATES-1:0][CMD_ID_W-1:0] stop_candidate_age;
  logic [STOP_CANDIDATES-1:0] stop_oldest;
  logic [CMD_ID_W-1:0] stop_next_id;

  always_comb begin
    stop_valid[0] = fail_dispatch || sig_failed;
    stop_candidate_id[0] = rq_wr;
    for (int e = 0; e < CMD_ENGINES; e++) begin
      stop_valid[e+1] = done_valid[e] && done[e].error;
      stop_candidate_id[e+1] = done[e].job.id;
    end
    stop_valid[STOP_HELD] = stop_q;
    stop_candidate_id[STOP_HELD] = stop_id_q;

    for (int k = 0; k < STOP_CANDIDATES; k++) begin
      stop_candidate_age[k] = age(stop_candidate_id[k], rq_rd);
    end

    stop_next_id = '0;
    for (int k = 0; k < STOP_CANDIDATES; k++) begin
      stop_oldest[k] = stop_valid[k];
      for (int j = 0; j < STOP_CANDIDATES; j++) begin
        if (j != k && stop_valid[j] && (stop_candidate_age[j] < stop_candidate_age[k])) begin
          stop_oldest[k] = 1'b0;
        end
      end
      if (stop_oldest[k]) begin
        stop_next_id = stop_next_id | stop_candidate_id[k];
      end
    end

    stop_event = |stop_valid[STOP_HELD-1:0];
  end

  // semaphores
  // Issue holds a signal for one cycle while the register port writes its semaphore, so the add
  // lands on the written value. The written value then needs no adder behind the input port.
  logic [SEM_COUNT-1:0][31:0] sem_sum;
  logic [SEM_COUNT-1:0] sem_write;

  always_comb begin
    for (int i = 0; i < SEM_COUNT; i++) begin
      sem_sum[i]   = sem_q[i] + sem_value;
      sem_write[i] = ctrl.sem_we && (ctrl.sem_idx == SEM_IDX_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sem_q <= '0;
    end else begin
      for (int i = 0; i < SEM_COUNT; i++) begin
        if (sem_write[i]) begin
          sem_q[i] <= ctrl.sem_wdata;
        end else if (sem_add && sem_idx == SEM_IDX_W'(i)) begin
          sem_q[i] <= sem_sum[i];
        end
      end
    end
  end

  assign sem = sem_q;

  // drain, sweep and halt
  logic drained;
  logic enter_drain;
  logic rec_failed_entry;

  assign rec_failed_entry = (rq_head.status == STAT_FAILED);

  // an error drains only once its FAILED record is written, so every older command has
  // retired with its engines still running
  always_comb begin
    state_d = state_q;
    case (state_q)
      CMD_RUN: begin
        if (rec_failed || (abort_req_q && !aborting_q) ||
            (rec_accept && rec_failed_entry && !aborting_q && !abort_req_q)) begin
          state_d = CMD_DRAIN;
        end
      end
      CMD_DRAIN: begin
        if (drained && !abort_req_q) begin
          state_d = (rec_error_q && !aborting_q) ? CMD_FINISH : CMD_SWEEP;
        end
      end
      CMD_SWEEP: begin
        // a waiting abort request can still move the end of the sweep
        if ((head_q == sweep_end_q && rec_count == '0 && !abort_req_q) || rec_failed) begin
          state_d = CMD_FINISH;
        end
      end
      default: state_d = CMD_RUN;
    endcase
  end

  // the abort is held for at least one cycle so a dropped descriptor is never seen as a
  // broken handshake, then until both engines report idle
  assign enter_drain = (state_q != CMD_DRAIN) && (state_d == CMD_DRAIN);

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
      (rec_count == '0) && !sig_busy && sb_cmd_idle;
  assign cmd_eng_abort = eng_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CMD_RUN;
      halted_q     <= 1'b0;
      aborting_q   <= 1'b0;
      abort_req_q  <= 1'b0;
      stop_q       <= 1'b0;
      stop_id_q    <= '0;
      rec_error_q  <= 1'b0;
      rec_stop_q   <= 1'b0;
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
    end else begin
      enable_q  <= ctrl.enable;
      int_set_q <= '0;

      if (int_command) begin
        int_set_q[{1'b0, int_vector}] <= 1'b1;
      end

      if (ctrl.head_we) begin
        head_q <= ctrl.head;
      end

      // the first failure fixes the cancel range, an older one moves the stop point
      if (stop_event && !aborting_q) begin
        stop_q <= 1'b1;
        if (!stop_q) begin
          sweep_end_q <= ctrl.tail;
        end
        stop_id_q <= stop_next_id;
      end

      // A clear acts in every state while halted. During an abort the restart is left to its
      // finish. The flags of an error latched since the halt are kept, and the assignments
      // below let an error latched or halting in this cycle override the clear.
      if (take_clear) begin
        halted_q    <= 1'b0;
        err_cause_q <= CAUSE_NONE;
        err_index_q <= '0;
        err_addr_q  <= '0;
        if (!perr_valid_q) begin
          rec_error_q <= 1'b0;
          rec_stop_q  <= 1'b0;
        end
      end

      // record writes
      if (rec_accept) begin
        head_q    <= (head_q + 1'b1) & ring_mask;
        retired_q <= retired_q + 1'b1;
        if (state_q == CMD_RUN && rec_failed_entry && !aborting_q && !abort_req_q) begin
          perr_valid_q <= 1'b1;
          perr_cause_q <= rq_head.cause;
          perr_index_q <= rq_head.slot;
          perr_addr_q  <= rq_head.addr;
        end
      end
      // An abort sweep after a record error writes its records again. The drain has taken every
      // response of the records behind the failed one by then.
      if (state_q == CMD_DRAIN && state_d == CMD_SWEEP) begin
        rec_stop_q <= 1'b0;
      end
      if (rec_failed) begin
        rec_error_q  <= 1'b1;
        rec_stop_q   <= 1'b1;
        perr_valid_q <= 1'b1;
        perr_cause_q <= wr_rsp_decerr ? CAUSE_RECORD_DECERR : CAUSE_RECORD_SLVERR;
        perr_index_q <= head_q;
        perr_addr_q  <= wr_rsp_addr;
      end

      // abort request, taken outside the finish cycle, each one taking the tail again
      if (abort_req_q && state_q != CMD_FINISH) begin
        abort_req_q <= 1'b0;
        aborting_q  <= 1'b1;
        sweep_end_q <= ctrl.tail;
      end
      if (ctrl.abort) begin
        abort_req_q <= 1'b1;
      end

      state_q <= state_d;
      if (state_q == CMD_FINISH) begin
        stop_q       <= 1'b0;
        aborting_q   <= 1'b0;
        perr_valid_q <= 1'b0;
        // An abort that lands in this cycle or waits here runs next. It takes precedence over
        // the halt of an error drain, and only its own end sets the interrupt.
        if (aborting_q && !abort_next) begin
          int_set_q[INT_ABORT_BIT] <= 1'b1;
        end
        if (perr_valid_q && (!(aborting_q || abort_next) || rec_error_q)) begin
          halted_q                 <= 1'b1;
          err_cause_q              <= perr_cause_q;
          err_index_q              <= perr_index_q;
          err_addr_q               <= is_axi_cause(perr_cause_q) ? perr_addr_q : '0;
          int_set_q[INT_ERROR_BIT] <= 1'b1;
        end
      end
    end
  end

  // status
  assign busy = (fetch_slot != head_q) || fetch_outstanding || wr_busy || sig_busy ||
      (state_q != CMD_RUN) || aborting_q || abort_req_q;

  always_comb begin
    cmd_regs_status.busy          = busy;
    cmd_regs_status.halted        = halted_q;
    cmd_regs_status.aborting      = aborting_q || abort_req_q;
    cmd_regs_status.signal_queued = wr_signal_queued;
    cmd_regs_status.head          = head_q;
    cmd_regs_status.retired       = retired_q;
    cmd_regs_status.err_cause     = err_cause_q;
    cmd_regs_status.err_index     = err_index_q;
    cmd_regs_status.err_addr      = err_addr_q;
    cmd_regs_status.int_set       = int_set_q;
    cmd_regs_status.sem           = sem_q;
  end

  always_comb begin
    ctl.state     = state_q;
    ctl.abort_req = abort_req_q;
    ctl.aborting  = aborting_q;
    ctl.stop      = stop_q;
    ctl.stop_id   = stop_id_q;
    ctl.rec_stop  = rec_stop_q;
    ctl.eng_abort = eng_abort_q;
    ctl.head      = head_q;
    ctl.sweep_end = sweep_end_q;
  end

endmodule
