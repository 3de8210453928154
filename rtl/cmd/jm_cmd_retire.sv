module jm_cmd_retire
  import jm_pkg::*;
  import jm_cmd_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // issue fields of the control state are not read here
    input jm_cmd_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // retirement queue
    input  logic                         rq_push,
    input  jm_retire_t                   rq_push_entry,
    output logic       [   CMD_ID_W-1:0] rq_wr,
    output logic       [   CMD_ID_W-1:0] rq_rd,
    output logic       [ RQ_COUNT_W-1:0] rq_count,
    output logic                         rq_pop,
    output jm_retire_t                   rq_head,
    input  logic       [CMD_ENGINES-1:0] done_valid,
    input  jm_done_t   [CMD_ENGINES-1:0] done,

    // record and signal writes
    input  logic                                sig_start,
    input  logic           [    AXI_ADDR_W-1:0] sig_addr,
    input  logic           [              31:0] sig_value,
    output logic                                wr_req_valid,
    input  logic                                wr_req_ready,
    output jm_cmd_wr_req_t                      wr_req,
    input  logic                                wr_rsp_valid,
    input  logic                                wr_rsp_ok,
    input  logic           [RECORD_STAGE_W-1:0] wr_drop_count,
    output logic                                rec_issue,
    output logic           [   REC_COUNT_W-1:0] rec_count,
    output logic                                rec_accept,
    output logic                                rec_failed
);

  function automatic logic is_axi_cause(jm_cause_e cause);
    return (cause >= CAUSE_READ_SLVERR) && (cause <= CAUSE_RECORD_DECERR);
  endfunction

  // retirement queue, entries in ring order
  jm_retire_t rq_q[RETIRE_DEPTH];
  logic [CMD_ID_W-1:0] rq_wr_q;
  logic [CMD_ID_W-1:0] rq_rd_q;
  logic [RQ_COUNT_W-1:0] rq_count_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // a record carries no address
  jm_retire_t rec_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rq_head = rq_q[rq_rd_q];
  assign rq_wr = rq_wr_q;
  assign rq_rd = rq_rd_q;
  assign rq_count = rq_count_q;

  // record requests in ring order, up to RECORD_DEPTH on the bus and RECORD_STAGE staged
  logic [REC_COUNT_W-1:0] rec_count_q;
  logic rec_hold_q;
  logic [CMD_ID_W-1:0] rec_ptr;
  logic rec_done;
  jm_status_e sweep_status;

  assign rec_ptr = rq_rd_q + CMD_ID_W'(rec_count_q);
  assign rec_entry = rq_q[rec_ptr];
  assign sweep_status = ctl.aborting ? STAT_ABORTED : STAT_CANCELLED;
  assign rec_done = (rec_count_q != '0) && wr_rsp_valid;
  assign rec_count = rec_count_q;

  // responses after a failed record write are dropped, so the head stops at the failed slot
  assign rec_accept = rec_done && wr_rsp_ok && !ctl.rec_stop;
  assign rec_failed = rec_done && !wr_rsp_ok && !ctl.rec_stop;
  assign rq_pop = rec_accept && (ctl.state != CMD_SWEEP);

  always_comb begin
    rec_issue = 1'b0;
    wr_req = '0;
    if (!ctl.rec_stop && wr_req_ready) begin
      if (ctl.state == CMD_RUN && !rec_hold_q && RQ_COUNT_W'(rec_count_q) < rq_count_q &&
          !rec_entry.pending) begin
        rec_issue = 1'b1;
        wr_req.record.slot = rec_entry.slot;
        wr_req.record.tag = rec_entry.tag;
        wr_req.record.status = rec_entry.status;
        wr_req.record.cause = rec_entry.cause;
      end else if (ctl.state == CMD_SWEEP && rec_count_q == '0 && ctl.head != ctl.sweep_end) begin
        rec_issue = 1'b1;
        wr_req.record.slot = ctl.head;
        wr_req.record.tag = '0;
        wr_req.record.status = sweep_status;
        wr_req.record.cause = CAUSE_NONE;
      end
    end
    if (sig_start) begin
      wr_req.signal   = 1'b1;
      wr_req.mem_addr = sig_addr;
      wr_req.value    = sig_value;
    end
  end

  assign wr_req_valid = rec_issue || sig_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_count_q <= '0;
      rec_hold_q  <= 1'b0;
    end else begin
      rec_count_q <= rec_count_q + REC_COUNT_W'(rec_issue) - REC_COUNT_W'(rec_done) -
          REC_COUNT_W'(wr_drop_count);
      if (rec_issue && ctl.state == CMD_RUN && rec_entry.status == STAT_FAILED) begin
        rec_hold_q <= 1'b1;
      end
      if (ctl.state == CMD_FINISH) begin
        rec_hold_q <= 1'b0;
      end
    end
  end

  // retirement queue update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_wr_q    <= '0;
      rq_rd_q    <= '0;
      rq_count_q <= '0;
    end else if (ctl.state == CMD_FINISH) begin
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
    for (int e = 0; e < CMD_ENGINES; e++) begin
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

endmodule
