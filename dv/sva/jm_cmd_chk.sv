module jm_cmd_chk
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jm_regs_cmd_t regs_cmd_ctrl,
    input jm_cmd_regs_t cmd_regs_status,

    input logic         cmd_dma_desc_valid,
    input logic         cmd_dma_desc_ready,
    input jm_dma_desc_t cmd_dma_desc,
    input logic         dma_cmd_done_valid,
    input jm_done_t     dma_cmd_done,
    input logic         cmd_seq_mm_valid,
    input logic         cmd_seq_mm_ready,
    input jm_mm_desc_t  cmd_seq_mm,
    input logic         seq_cmd_done_valid,
    input jm_done_t     seq_cmd_done,
    input logic         cmd_eng_abort,
    input logic         dma_cmd_idle,
    input logic         seq_cmd_idle,

    input logic                                        cmd_axi_ar_valid,
    input logic                                        cmd_axi_ar_ready,
    input jm_axi_addr_t                                cmd_axi_ar,
    input logic                                        cmd_axi_aw_valid,
    input logic                                        cmd_axi_aw_ready,
    input jm_axi_addr_t                                cmd_axi_aw,
    input logic                                        axi_cmd_b_valid,
    input logic                                        record_issue,
    input logic         [                  SLOT_W-1:0] record_slot,
    input logic         [ jm_cmd_pkg::REC_COUNT_W-1:0] record_count,
    input logic                                        cmd_vpu_pp_valid,
    input logic                                        cmd_vpu_pp_ready,
    input jm_pp_desc_t                                 cmd_vpu_pp,
    input logic         [jm_cmd_pkg::RETIRE_DEPTH-1:0] sb_cmd_granted,

    // decode, retirement queue and stop point
    input logic                                    dec_valid,
    input logic                                    dec_ready,
    input jm_cmd_pkg::jm_cmd_kind_e                dec_kind,
    input logic                                    rq_push,
    input logic                     [CMD_ID_W-1:0] rq_wr,
    input logic                                    rq_pop,
    input logic                     [CMD_ID_W-1:0] rq_rd,
    input logic                     [  SLOT_W-1:0] rq_push_slot,
    input logic                     [         2:0] done_valid,
    input jm_done_t                 [         2:0] done,
    input logic                                    cmd_running,
    input logic                                    cmd_aborting,
    input logic                                    cmd_finish,
    input logic                                    record_stop,
    input logic                     [  SLOT_W-1:0] sweep_end,
    input logic                                    cmd_stop,
    input logic                     [CMD_ID_W-1:0] cmd_stop_id,

    input logic       fetch_beat,
    input logic [1:0] fetch_resp,
    input logic       write_rsp_valid,
    input logic [1:0] write_rsp_resp,
    input logic       signal_busy
);

  localparam int unsigned IDS = jm_cmd_pkg::RETIRE_DEPTH;
  localparam int unsigned ENGINES = 3;

  function automatic logic [CMD_ID_W-1:0] age(logic [CMD_ID_W-1:0] id, logic [CMD_ID_W-1:0] oldest);
    return id - oldest;
  endfunction

  // A known failure withdraws a descriptor that is not older than the stop point, with the age
  // test of the descriptor registers in jm_cmd.
  function automatic logic withdrawn(logic [CMD_ID_W-1:0] id);
    return cmd_stop && !(age(id, rq_rd) < age(cmd_stop_id, rq_rd));
  endfunction

  // descriptors held until taken, unless the engines are told to abort or a failure
  // withdraws a younger one
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_dma_desc_valid && !cmd_dma_desc_ready |=> withdrawn(
      cmd_dma_desc.job.id
  ) || (cmd_dma_desc_valid && $stable(
      cmd_dma_desc
  )))
  else $error("DMA descriptor of id %0d dropped before ready", $past(cmd_dma_desc.job.id));
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_seq_mm_valid && !cmd_seq_mm_ready |=> withdrawn(
      cmd_seq_mm.job.id
  ) || (cmd_seq_mm_valid && $stable(
      cmd_seq_mm
  )))
  else $error("matmul descriptor of id %0d dropped before ready", $past(cmd_seq_mm.job.id));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_axi_ar_valid && !cmd_axi_ar_ready |=> cmd_axi_ar_valid && $stable(
      cmd_axi_ar
  ));
  // staged records are withdrawn after a failed record write
  assert property (@(posedge clk) disable iff (!rst_n || record_stop)
      cmd_axi_aw_valid && !cmd_axi_aw_ready |=> cmd_axi_aw_valid && $stable(
      cmd_axi_aw
  ));

  // record and signal writes between their address handshake and their response
  logic [3:0] writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + 4'(cmd_axi_aw_valid && cmd_axi_aw_ready) - 4'(axi_cmd_b_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(writes_q) <= jm_cmd_pkg::RECORD_DEPTH)
  else $error("%0d record and signal writes outstanding", writes_q);

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_vpu_pp_valid && !cmd_vpu_pp_ready |=> withdrawn(
      cmd_vpu_pp.job.id
  ) || (cmd_vpu_pp_valid && $stable(
      cmd_vpu_pp
  )))
  else $error("post-process descriptor of id %0d dropped before ready", $past(cmd_vpu_pp.job.id));

  // the engines see the abort end only after both reported idle
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cmd_eng_abort
  ) |-> $past(
      dma_cmd_idle && seq_cmd_idle
  ))
  else $error("abort released before the DMA and the sequencer were idle");

  // nothing younger than a known failure is offered to an engine
  assert property (@(posedge clk) disable iff (!rst_n) cmd_stop && cmd_dma_desc_valid |-> age(
      cmd_dma_desc.job.id, rq_rd
  ) < age(
      cmd_stop_id, rq_rd
  ))
  else $error("DMA descriptor of id %0d offered behind a failure", cmd_dma_desc.job.id);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_stop && cmd_seq_mm_valid |-> age(
      cmd_seq_mm.job.id, rq_rd
  ) < age(
      cmd_stop_id, rq_rd
  ))
  else $error("matmul descriptor of id %0d offered behind a failure", cmd_seq_mm.job.id);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_stop && cmd_vpu_pp_valid |-> age(
      cmd_vpu_pp.job.id, rq_rd
  ) < age(
      cmd_stop_id, rq_rd
  ))
  else $error("post-process descriptor of id %0d offered behind a failure", cmd_vpu_pp.job.id);

  // a descriptor reaches its engine only while its command is granted
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_dma_desc_valid |-> sb_cmd_granted[cmd_dma_desc.job.id])
  else $error("DMA descriptor of id %0d without a grant", cmd_dma_desc.job.id);
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_seq_mm_valid |-> sb_cmd_granted[cmd_seq_mm.job.id])
  else $error("matmul descriptor of id %0d without a grant", cmd_seq_mm.job.id);
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_vpu_pp_valid |-> sb_cmd_granted[cmd_vpu_pp.job.id])
  else $error("post-process descriptor of id %0d without a grant", cmd_vpu_pp.job.id);

  // the head moves by one slot per retired command, or by a register write
  logic [SLOT_W-1:0] mask;

  assign mask = SLOT_W'((32'd1 << regs_cmd_ctrl.ring_log2) - 32'd1);

  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      regs_cmd_ctrl.head_we
  ) && $changed(
      cmd_regs_status.head
  ) |-> cmd_regs_status.head == (($past(
      cmd_regs_status.head
  ) + 1'b1) & mask) && cmd_regs_status.retired == $past(
      cmd_regs_status.retired
  ) + 1)
  else $error("head jumped from %0d to %0d", $past(cmd_regs_status.head), cmd_regs_status.head);

  // records are issued in ring order from the oldest command not yet retired
  assert property (@(posedge clk) disable iff (!rst_n)
      record_issue |-> record_slot == ((cmd_regs_status.head + SLOT_W'(record_count)) & mask))
  else
    $error(
        "record for slot %0d with head at %0d and %0d in flight",
        record_slot,
        cmd_regs_status.head,
        record_count
    );

  // command state by retirement queue entry
  logic issue;
  logic issue_engine;
  logic [1:0] issue_target;
  logic [ENGINES-1:0] eng_valid;
  logic [ENGINES-1:0] eng_ready;
  logic [ENGINES-1:0] accept;
  logic [ENGINES-1:0][CMD_ID_W-1:0] eng_id;
  logic [IDS-1:0] live_q;
  logic [IDS-1:0] engine_q;
  logic [IDS-1:0][1:0] target_q;
  logic [IDS-1:0] dispatched_q;
  logic [IDS-1:0] complete_q;
  logic [IDS-1:0][SLOT_W-1:0] slot_q;
  logic [CMD_ID_W-1:0] next_pop_q;

  assign issue = dec_valid && dec_ready;
  assign issue_engine = (dec_kind == jm_cmd_pkg::KIND_DMA) || (dec_kind == jm_cmd_pkg::KIND_MM) ||
      (dec_kind == jm_cmd_pkg::KIND_PP);
  assign issue_target = (dec_kind == jm_cmd_pkg::KIND_MM) ? 2'd1 :
      (dec_kind == jm_cmd_pkg::KIND_PP) ? 2'd2 : 2'd0;
  assign eng_valid = {cmd_vpu_pp_valid, cmd_seq_mm_valid, cmd_dma_desc_valid};
  assign eng_ready = {cmd_vpu_pp_ready, cmd_seq_mm_ready, cmd_dma_desc_ready};
  assign eng_id = {cmd_vpu_pp.job.id, cmd_seq_mm.job.id, cmd_dma_desc.job.id};
  assign accept = eng_valid & eng_ready & {ENGINES{!cmd_eng_abort}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= '0;
      engine_q     <= '0;
      target_q     <= '0;
      dispatched_q <= '0;
      complete_q   <= '0;
      slot_q       <= '0;
      next_pop_q   <= '0;
    end else if (cmd_finish) begin
      live_q       <= '0;
      dispatched_q <= '0;
      complete_q   <= '0;
      next_pop_q   <= '0;
    end else begin
      if (rq_push) begin
        live_q[rq_wr]       <= 1'b1;
        engine_q[rq_wr]     <= issue && issue_engine;
        target_q[rq_wr]     <= issue_target;
        dispatched_q[rq_wr] <= 1'b0;
        complete_q[rq_wr]   <= 1'b0;
        slot_q[rq_wr]       <= rq_push_slot;
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (accept[e]) begin
          dispatched_q[eng_id[e]] <= 1'b1;
        end
        if (done_valid[e]) begin
          complete_q[done[e].job.id] <= 1'b1;
        end
      end
      if (rq_pop) begin
        live_q[rq_rd] <= 1'b0;
        next_pop_q    <= next_pop_q + 1'b1;
      end
    end
  end

  // every engine command enters a free retirement entry as it leaves decode
  assert property (@(posedge clk) disable iff (!rst_n) issue && issue_engine |-> rq_push)
  else $error("engine command left decode without a retirement entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_push |-> !live_q[rq_wr] || (rq_pop && rq_rd == rq_wr))
  else $error("id %0d reused before its command retired", rq_wr);

  // one dispatch per command, to the engine of its kind
  for (genvar e = 0; e < ENGINES; e++) begin : g_dispatch
    assert property (@(posedge clk) disable iff (!rst_n)
        accept[e] |-> live_q[eng_id[e]] && engine_q[eng_id[e]] && !dispatched_q[eng_id[e]] &&
        target_q[eng_id[e]] == 2'(e))
    else $error("engine %0d took id %0d twice, unissued or of another engine", e, eng_id[e]);
  end

  // retirement once each, in ring order, after the engine completed
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_pop |-> live_q[rq_rd] && rq_rd == next_pop_q && slot_q[rq_rd] == cmd_regs_status.head &&
      (!engine_q[rq_rd] || (dispatched_q[rq_rd] && complete_q[rq_rd])))
  else $error("id %0d retired out of order, twice or before its engine completed", rq_rd);

  // a fence waits for every earlier engine command, and an engine command behind a fence for
  // every record before it
  logic fence_q;
  logic [CMD_ID_W-1:0] fence_id_q;
  logic fence_issue;

  assign fence_issue = issue && (dec_kind == jm_cmd_pkg::KIND_FENCE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q    <= 1'b0;
      fence_id_q <= '0;
    end else if (cmd_finish) begin
      fence_q <= 1'b0;
    end else if (fence_issue) begin
      fence_q    <= 1'b1;
      fence_id_q <= rq_wr;
    end else if (rq_pop && rq_rd == fence_id_q) begin
      fence_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_issue |-> (live_q & engine_q & ~complete_q) == '0)
  else $error("fence issued with an earlier engine command not done");
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_engine && fence_q |-> rq_rd == fence_id_q)
  else
    $error(
        "engine command id %0d issued before the records ahead of fence id %0d returned",
        rq_wr,
        fence_id_q
    );

  // no descriptor younger than the stop point is offered once the stop point is set; the one
  // already in a descriptor register can still be taken until the drain
  logic fail_now;
  logic [CMD_ID_W-1:0] fail_now_id;
  logic fail_q;
  logic fail_late_q;
  logic [CMD_ID_W-1:0] fail_id_q;
  logic [CMD_ID_W-1:0] fail_id_late_q;
  logic [ENGINES-1:0] held_offer_q;
  logic [ENGINES-1:0] new_offer;

  always_comb begin
    fail_now = issue && (dec_kind == jm_cmd_pkg::KIND_FAIL);
    fail_now_id = rq_wr;
    for (int e = 0; e < ENGINES; e++) begin
      if (done_valid[e] && done[e].error && (!fail_now || age(
              done[e].job.id, rq_rd
          ) < age(
              fail_now_id, rq_rd
          ))) begin
        fail_now = 1'b1;
        fail_now_id = done[e].job.id;
      end
    end
  end

  assign new_offer = eng_valid & ~held_offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q         <= 1'b0;
      fail_late_q    <= 1'b0;
      fail_id_q      <= '0;
      fail_id_late_q <= '0;
      held_offer_q   <= '0;
    end else if (cmd_finish) begin
      fail_q       <= 1'b0;
      fail_late_q  <= 1'b0;
      held_offer_q <= '0;
    end else begin
      if (fail_now && !cmd_aborting) begin
        fail_q <= 1'b1;
        if (!fail_q || age(fail_now_id, rq_rd) < age(fail_id_q, rq_rd)) begin
          fail_id_q <= fail_now_id;
        end
      end
      fail_late_q    <= fail_q;
      fail_id_late_q <= fail_id_q;
      held_offer_q   <= eng_valid & ~eng_ready & {ENGINES{!cmd_eng_abort}};
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_stop
    assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort || !cmd_running)
        new_offer[e] && fail_late_q |-> age(
        eng_id[e], rq_rd
    ) < age(
        fail_id_late_q, rq_rd
    ))
    else
      $error(
          "engine %0d offered id %0d, younger than failing id %0d", e, eng_id[e], fail_id_late_q
      );
  end

  // a drain ends with every slot up to the latched tail retired, unless a record write failed
  // and no abort sweep has written records since
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_finish && !record_stop |-> cmd_regs_status.head == sweep_end)
  else $error("sweep ended at slot %0d before slot %0d", cmd_regs_status.head, sweep_end);

  // CLEAR_ERROR while halted, in any state
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cmd_ctrl.clear_error && cmd_regs_status.halted && !cmd_finish |=>
      !cmd_regs_status.halted && cmd_regs_status.err_cause == CAUSE_NONE &&
      cmd_regs_status.err_index == '0 && cmd_regs_status.err_addr == '0)
  else $error("CLEAR_ERROR left HALTED or the ERR registers set");

  // only a record error that the abort latched before the clear can halt again in the finish
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cmd_ctrl.clear_error && cmd_regs_status.halted && cmd_finish |=>
      !cmd_regs_status.halted || cmd_regs_status.err_cause == CAUSE_RECORD_SLVERR ||
      cmd_regs_status.err_cause == CAUSE_RECORD_DECERR)
  else $error("CLEAR_ERROR in the finish cycle left cause %0d", cmd_regs_status.err_cause);

  // error responses by requester
  typedef enum logic [2:0] {
    REQ_FETCH,
    REQ_LOAD,
    REQ_STORE,
    REQ_RECORD,
    REQ_SIGNAL,
    REQ_PREFETCH,
    REQ_C_STORE
  } requester_e;

  covergroup cg_error with function sample (requester_e requester, logic decerr);
    cp_requester: coverpoint requester {
      bins fetch = {REQ_FETCH};
      bins load = {REQ_LOAD};
      bins store = {REQ_STORE};
      bins record = {REQ_RECORD};
      bins signal = {REQ_SIGNAL};
      bins prefetch = {REQ_PREFETCH};
      bins c_store = {REQ_C_STORE};
    }
    cp_response: coverpoint decerr {bins slverr = {0}; bins decerr = {1};}
    x_requester_response: cross cp_requester, cp_response;
  endgroup

  cg_error error_cover = new;

  function automatic logic axi_error(logic [1:0] resp);
    return resp == AXI_RESP_SLVERR || resp == AXI_RESP_DECERR;
  endfunction

  function automatic logic write_cause(jm_cause_e cause);
    return cause == CAUSE_WRITE_SLVERR || cause == CAUSE_WRITE_DECERR;
  endfunction

  function automatic logic read_cause(jm_cause_e cause);
    return cause == CAUSE_READ_SLVERR || cause == CAUSE_READ_DECERR;
  endfunction

  // the done of a load or store comes from the DMA, that of a matmul from the sequencer
  always @(posedge clk) begin
    if (rst_n) begin
      if (fetch_beat && axi_error(fetch_resp)) error_cover.sample(REQ_FETCH, fetch_resp[0]);
      if (write_rsp_valid && axi_error(write_rsp_resp)) begin
        if (signal_busy) error_cover.sample(REQ_SIGNAL, write_rsp_resp[0]);
        else if (record_count != '0) error_cover.sample(REQ_RECORD, write_rsp_resp[0]);
      end
      if (dma_cmd_done_valid && dma_cmd_done.error) begin
        if (read_cause(dma_cmd_done.cause)) error_cover.sample(REQ_LOAD, dma_cmd_done.cause[0]);
        if (write_cause(dma_cmd_done.cause)) error_cover.sample(REQ_STORE, dma_cmd_done.cause[0]);
      end
      if (seq_cmd_done_valid && seq_cmd_done.error) begin
        if (read_cause(seq_cmd_done.cause)) error_cover.sample(REQ_PREFETCH, seq_cmd_done.cause[0]);
        if (write_cause(seq_cmd_done.cause)) error_cover.sample(REQ_C_STORE, seq_cmd_done.cause[0]);
      end
    end
  end

  // matmul format pairs and output conversions of matmuls and post-processes
  covergroup cg_formats with function sample (jm_in_fmt_e a_fmt, jm_in_fmt_e b_fmt);
    cp_pair: coverpoint {
      a_fmt, b_fmt
    } {
      bins int8_int8 = {{FMT_INT8, FMT_INT8}};
      bins int8_uint8 = {{FMT_INT8, FMT_UINT8}};
      bins uint8_int8 = {{FMT_UINT8, FMT_INT8}};
      bins uint8_uint8 = {{FMT_UINT8, FMT_UINT8}};
      bins e4m3_e4m3 = {{FMT_E4M3, FMT_E4M3}};
      bins e4m3_e5m2 = {{FMT_E4M3, FMT_E5M2}};
      bins e5m2_e4m3 = {{FMT_E5M2, FMT_E4M3}};
      bins e5m2_e5m2 = {{FMT_E5M2, FMT_E5M2}};
      bins e2m1_e2m1 = {{FMT_E2M1, FMT_E2M1}};
    }
  endgroup

  covergroup cg_output with function sample (jm_out_fmt_e out_fmt, logic ovf_nan);
    cp_format: coverpoint out_fmt {
      bins int32 = {OUT_INT32};
      bins fp32 = {OUT_FP32};
      bins bf16 = {OUT_BF16};
      bins e4m3 = {OUT_E4M3};
      bins e5m2 = {OUT_E5M2};
      bins int8 = {OUT_INT8};
    }
    cp_overflow: coverpoint ovf_nan {bins saturate = {0}; bins nan = {1};}
    x_format_overflow: cross cp_format, cp_overflow;
  endgroup

  cg_formats format_cover = new;
  cg_output  output_cover = new;

  always @(posedge clk) begin
    if (rst_n && cmd_seq_mm_valid && cmd_seq_mm_ready) begin
      format_cover.sample(cmd_seq_mm.a_fmt, cmd_seq_mm.b_fmt);
      output_cover.sample(cmd_seq_mm.out.out_fmt, cmd_seq_mm.out.ovf_nan);
    end
    if (rst_n && cmd_vpu_pp_valid && cmd_vpu_pp_ready) begin
      output_cover.sample(cmd_vpu_pp.out_fmt, cmd_vpu_pp.ovf_nan);
    end
  end

  // head write only while disabled and idle
  assert property (@(posedge clk) disable iff (!rst_n) regs_cmd_ctrl.head_we |-> !$past(
      cmd_regs_status.busy
  ) && !regs_cmd_ctrl.enable);

endmodule
