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

  localparam int unsigned ENGINE_DMA = 0;
  localparam int unsigned ENGINE_MM = 1;
  localparam int unsigned ENGINE_PP = 2;

  function automatic logic [1:0] engine_of(jm_cmd_kind_e kind);
    case (kind)
      KIND_MM: return 2'd1;
      KIND_PP: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  // age in the retirement queue, 0 for the oldest entry
  function automatic logic [CMD_ID_W-1:0] age(logic [CMD_ID_W-1:0] id, logic [CMD_ID_W-1:0] oldest);
    return id - oldest;
  endfunction

  jm_cmd_ctl_t ctl;

  // ring size and base
  // Fetch and control read flopped copies, because the burst sizing behind the input port misses
  // the clock. Both are written only while the ring is disabled, at least three cycles before the
  // enable.
  logic [SLOT_W-1:0] ring_mask_q;
  logic [AXI_ADDR_W-1:0] ring_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask_q <= '0;
      ring_base_q <= '0;
    end else begin
      ring_mask_q <= SLOT_W'((32'd1 << regs_cmd_ctrl.ring_log2) - 32'd1);
      ring_base_q <= regs_cmd_ctrl.ring_base;
    end
  end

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

  jm_cmd_fetch #(
      .BUILD(BUILD)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (fetch_run),
      .restart          (restart),
      .restart_slot     (restart_slot),
      .ring_base        (ring_base_q),
      .ring_mask        (ring_mask_q),
      .tail             (regs_cmd_ctrl.tail),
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
  logic wr_signal_queued;
  logic wr_rsp_ok;
  logic [RECORD_STAGE_W-1:0] wr_drop_count;

  jm_cmd_write #(
      .BUILD(BUILD)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .cq_base         (regs_cmd_ctrl.cq_base),
      .req_valid       (wr_req_valid),
      .req_ready       (wr_req_ready),
      .req             (wr_req),
      .stop            (ctl.rec_stop),
      .drop_count      (wr_drop_count),
      .rsp_valid       (wr_rsp_valid),
      .rsp_resp        (wr_rsp_resp),
      .rsp_addr        (wr_rsp_addr),
      .busy            (wr_busy),
      .signal_queued   (wr_signal_queued),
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

  // ring control, errors and abort
  logic [SEM_COUNT-1:0][31:0] sem;
  logic sig_busy_q;
  logic [SLOT_W-1:0] sig_slot_q;
  logic [TAG_W-1:0] sig_tag_q;
  logic sig_failed;
  logic fail_dispatch;
  logic sem_add;
  logic int_command;
  logic [CMD_ENGINES-1:0] done_valid;
  jm_done_t [CMD_ENGINES-1:0] done;
  logic [CMD_ID_W-1:0] rq_wr;
  logic [CMD_ID_W-1:0] rq_rd;
  logic [RQ_COUNT_W-1:0] rq_count;
  jm_retire_t rq_head;
  logic [REC_COUNT_W-1:0] rec_count;
  logic rec_accept;
  logic rec_failed;

  jm_cmd_control u_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cmd_ctrl    (regs_cmd_ctrl),
      .ring_mask        (ring_mask_q),
      .cmd_regs_status  (cmd_regs_status),
      .ctl              (ctl),
      .fetch_run        (fetch_run),
      .restart          (restart),
      .restart_slot     (restart_slot),
      .fetch_slot       (fetch_slot),
      .fetch_outstanding(fetch_outstanding),
      .fail_dispatch    (fail_dispatch),
      .sem_add          (sem_add),
      .sem_idx          (dec.sem),
      .sem_value        (dec.value),
      .sem              (sem),
      .int_command      (int_command),
      .int_vector       (dec.vector),
      .sig_busy         (sig_busy_q),
      .sig_failed       (sig_failed),
      .done_valid       (done_valid),
      .done             (done),
      .rq_wr            (rq_wr),
      .rq_rd            (rq_rd),
      .rq_head          (rq_head),
      .rec_count        (rec_count),
      .rec_accept       (rec_accept),
      .rec_failed       (rec_failed),
      .wr_rsp_decerr    (wr_rsp_resp[0]),
      .wr_rsp_addr      (wr_rsp_addr),
      .wr_busy          (wr_busy),
      .wr_signal_queued (wr_signal_queued),
      .cmd_eng_abort    (cmd_eng_abort),
      .dma_cmd_idle     (dma_cmd_idle),
      .seq_cmd_idle     (seq_cmd_idle),
      .sb_cmd_idle      (sb_cmd_idle)
  );

  // retirement queue and records
  logic rq_push;
  jm_retire_t rq_push_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic rq_pop;
  logic rec_issue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sig_start;

  jm_cmd_retire u_retire (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl          (ctl),
      .rq_push      (rq_push),
      .rq_push_entry(rq_push_entry),
      .rq_wr        (rq_wr),
      .rq_rd        (rq_rd),
      .rq_count     (rq_count),
      .rq_pop       (rq_pop),
      .rq_head      (rq_head),
      .done_valid   (done_valid),
      .done         (done),
      .sig_start    (sig_start),
      .sig_addr     (dec.mem_addr),
      .sig_value    (dec.value),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ok    (wr_rsp_ok),
      .wr_drop_count(wr_drop_count),
      .rec_issue    (rec_issue),
      .rec_count    (rec_count),
      .rec_accept   (rec_accept),
      .rec_failed   (rec_failed)
  );

  // engine completions
  assign done[ENGINE_DMA] = dma_cmd_done;
  assign done[ENGINE_MM] = seq_cmd_done;
  assign done[ENGINE_PP] = vpu_cmd_done;
  assign done_valid = {vpu_cmd_done_valid, seq_cmd_done_valid, dma_cmd_done_valid} &
      {CMD_ENGINES{ctl.state == CMD_RUN}};

  // issue in ring order
  logic all_retired;
  logic rq_full;
  logic can_issue;
  logic ranges_ready;
  logic ranges_valid;
  logic [CMD_ENGINES-1:0] queue_push;
  logic [CMD_ENGINES-1:0] queue_push_ready;
  logic [31:0] wait_sem;
  logic sem_port_write;
  jm_dma_desc_t dma_push_desc;
  jm_mm_desc_t mm_push_desc;
  jm_pp_desc_t pp_push_desc;

  logic [RETIRE_DEPTH-1:0] pending_q;
  logic all_done;
  logic fence_issue;
  logic fence_held_q;
  logic [CMD_ID_W-1:0] fence_id_q;
  logic fence_hold;

  assign rq_full = (rq_count == RQ_COUNT_W'(RETIRE_DEPTH));
  assign all_retired = (rq_count == '0) && !sig_busy_q;
  assign all_done = (pending_q == '0);
  assign fence_hold = fence_held_q && (rq_rd != fence_id_q);
  assign can_issue = (ctl.state == CMD_RUN) && !ctl.stop && !ctl.abort_req &&
      !regs_cmd_ctrl.issue_hold && dec_valid && !rq_full && !sig_busy_q;
  assign wait_sem = sem[dec.sem];
  assign sem_port_write = regs_cmd_ctrl.sem_we && (regs_cmd_ctrl.sem_idx == dec.sem);

  always_comb begin
    dma_push_desc = dec.dma;
    dma_push_desc.job.id = rq_wr;
    mm_push_desc = dec.mm;
    mm_push_desc.job.id = rq_wr;
    pp_push_desc = dec.pp;
    pp_push_desc.job.id = rq_wr;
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
          if (ranges_ready && queue_push_ready[engine_of(dec.kind)] && !fence_hold) begin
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
          if (all_retired && (dec.mem_write ? wr_req_ready : !sem_port_write)) begin
            dec_ready = 1'b1;
            sem_add   = !dec.mem_write;
            sig_start = dec.mem_write;
            rq_push   = !dec.mem_write;
          end
        end
        KIND_FENCE: begin
          if (all_done) begin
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

  assign fence_issue = can_issue && (dec.kind == KIND_FENCE) && all_done;

  // engine commands not yet done, by retirement id
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (ctl.state == CMD_FINISH) begin
      pending_q <= '0;
    end else begin
      for (int e = 0; e < CMD_ENGINES; e++) begin
        if (done_valid[e]) begin
          pending_q[done[e].job.id] <= 1'b0;
        end
      end
      if (rq_push && rq_push_entry.pending) begin
        pending_q[rq_wr] <= 1'b1;
      end
    end
  end

  // A fence goes out once every earlier command is done, with their records still in flight,
  // because records of one ID land in ring order. Engine commands behind it wait until the
  // fence is the oldest entry, so their memory accesses still follow every earlier record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_held_q <= 1'b0;
      fence_id_q   <= '0;
    end else if (ctl.state == CMD_FINISH) begin
      fence_held_q <= 1'b0;
    end else if (fence_issue) begin
      fence_held_q <= 1'b1;
      fence_id_q   <= rq_wr;
    end else if (rq_rd == fence_id_q) begin
      fence_held_q <= 1'b0;
    end
  end

  // scoreboard registration
  jm_cmd_ranges u_ranges (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (ctl.eng_abort),
      .in_valid         (ranges_valid),
      .in_ready         (ranges_ready),
      .in_id            (rq_wr),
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

  assign sig_failed = sig_busy_q && wr_rsp_valid && !wr_rsp_ok;

  // engine queues, each head enters its engine once granted and older than the stop point
  logic dispatch_run;
  logic [CMD_ENGINES-1:0][CMD_ID_W-1:0] queue_head_id;
  logic [CMD_ENGINES-1:0] queue_allowed;

  assign dispatch_run = (ctl.state == CMD_RUN) && !ctl.abort_req && !ctl.eng_abort;

  logic [CMD_ENGINES-1:0][CMD_ID_W-1:0] queue_out_id;
  logic [CMD_ENGINES-1:0] queue_out_allowed;

  always_comb begin
    for (int e = 0; e < CMD_ENGINES; e++) begin
      queue_allowed[e] = dispatch_run &&
          (!ctl.stop || age(queue_head_id[e], rq_rd) < age(ctl.stop_id, rq_rd));
      queue_out_allowed[e] = !ctl.stop || age(queue_out_id[e], rq_rd) < age(ctl.stop_id, rq_rd);
    end
  end

  jm_cmd_queue #(
      .desc_t(jm_dma_desc_t),
      .DEPTH (DMA_QUEUE_DEPTH)
  ) u_dma_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (ctl.eng_abort),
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
      .flush       (ctl.eng_abort),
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
      .flush       (ctl.eng_abort),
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

  // Releases and the flush are driven from flops, because the scoreboard's registration ready
  // depends on them in the same cycle.
  logic [CMD_ENGINES-1:0] release_valid_q;
  logic [CMD_ENGINES-1:0][CMD_ID_W-1:0] release_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= '0;
      release_id_q <= '0;
    end else begin
      release_valid_q <= done_valid;
      for (int e = 0; e < CMD_ENGINES; e++) begin
        if (done_valid[e]) begin
          release_id_q[e] <= done[e].job.id;
        end
      end
    end
  end

  assign cmd_sb_release_valid = release_valid_q;
  assign cmd_sb_release_id = release_id_q;
  assign cmd_sb_flush_valid = ctl.eng_abort;
  assign cmd_sb_flush_ids = '1;
  assign cmd_sb_oldest_valid = (rq_count != '0);
  assign cmd_sb_oldest_id = rq_rd;

  // signal write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_busy_q <= 1'b0;
      sig_slot_q <= '0;
      sig_tag_q  <= '0;
    end else if (sig_start) begin
      sig_busy_q <= 1'b1;
      sig_slot_q <= dec.slot;
      sig_tag_q  <= dec.tag;
    end else if (sig_busy_q && wr_rsp_valid) begin
      sig_busy_q <= 1'b0;
    end
  end

endmodule
