// control state in the cycle in which an ABORT write lands
jm_cmd_pkg::jm_cmd_state_e abort_state;
bit abort_halted;
bit abort_beside_sweep_end = 1'b0;

always @(posedge clk) begin
  if (regs_cmd_ctrl.abort) begin
    abort_state  = u_cmd.ctl.state;
    abort_halted = cmd_regs_status.halted;
    if (u_cmd.ctl.state == jm_cmd_pkg::CMD_SWEEP && u_cmd.rec_accept &&
        ((u_cmd.ctl.head + 1'b1) & u_cmd.ring_mask_q) == u_cmd.ctl.sweep_end) begin
      abort_beside_sweep_end = 1'b1;
    end
  end
end

function automatic void restore_memory();
  u_mem.min_latency = 0;
  u_mem.max_latency = 20;
  u_mem.ready_percent = 70;
  u_mem.respond_percent = 80;
endfunction

// A second ABORT written while the first one still sweeps must also abort the commands that
// were published between the two writes.
task automatic test_abort_twice();
  logic [31:0] status;
  logic [ 1:0] resp;
  $display("test second abort during an abort");
  setup_ring(4);
  u_mem.min_latency = 60;
  u_mem.max_latency = 60;
  push_cmd(sem_cmd(OP_SEM_WAIT, 16'hA100, 10, 1), STAT_ABORTED);
  for (int i = 1; i < 5; i++) push_cmd(misc_cmd(OP_FENCE, 16'(16'hA100 + i)), STAT_ABORTED);
  doorbell();
  repeat (400) @(posedge clk);
  wr(REG_CTRL, 32'h3);
  reg_read(REG_STATUS, status, resp);
  if (!status[2]) fail("the first abort ended before the ring was extended");
  for (int i = 5; i < 8; i++) push_cmd(misc_cmd(OP_FENCE, 16'(16'hA100 + i)), STAT_ABORTED);
  doorbell();
  wr(REG_CTRL, 32'h3);
  reg_read(REG_STATUS, status, resp);
  if (!status[2]) fail("the first abort ended before the second ABORT write");
  wait_idle();
  check_records("second abort during an abort");
  rd_check(REG_RING_HEAD, 8);
  rd_check(REG_STATUS, 0);
  rd_check(REG_INT_STATUS, 32'h200);
  wr(REG_INT_STATUS, 32'h200);
  rd_check(REG_SEM_BASE + 40, 0);
  restore_memory();
endtask

// An ABORT that lands in the cycle in which the last CANCELLED record of an error sweep is
// answered must abort the command published behind the latched tail, without a halt.
task automatic test_abort_sweep_end();
  int unsigned bad_slot;
  $display("test abort at the end of a cancel sweep");
  setup_ring(4);
  u_mem.min_latency = 0;
  u_mem.max_latency = 0;
  u_mem.ready_percent = 100;
  u_mem.respond_percent = 100;
  for (int i = 0; i < 6; i++) push_cmd(misc_cmd(OP_FENCE, 16'(16'hA200 + i)), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("ring up to slot 6");

  bad_slot = sw_tail;
  push_cmd(misc_cmd(jm_opcode_e'(8'h66), 16'hA206), STAT_FAILED, CAUSE_OPCODE);
  push_cmd(misc_cmd(OP_FENCE, 16'hA207), STAT_CANCELLED);
  abort_beside_sweep_end = 1'b0;
  doorbell();

  // the record of slot 7 waits for its response until the ABORT write is taken
  while (u_cmd.ctl.state != jm_cmd_pkg::CMD_DRAIN) @(negedge clk);
  u_mem.respond_percent = 0;
  push_cmd(misc_cmd(OP_FENCE, 16'hA208), STAT_ABORTED);
  doorbell();
  while (!(u_cmd.ctl.state == jm_cmd_pkg::CMD_SWEEP && cmd_axi_w_valid && cmd_axi_w_ready))
    @(negedge clk);
  fork
    wr(REG_CTRL, 32'h3);
    begin
      while (!u_regs.abort_pending) @(negedge clk);
      u_mem.respond_percent = 100;
    end
  join
  wait_idle();
  if (!abort_beside_sweep_end) fail("the ABORT write did not land beside the last sweep response");
  check_records("abort at the end of a cancel sweep");
  rd_check(REG_RING_HEAD, 9);
  rd_check(REG_STATUS, 0);
  rd_check(REG_INT_STATUS, 32'h200);
  wr(REG_INT_STATUS, 32'h200);
  restore_memory();
endtask

// After a failed record write the engine halts. An abort then writes ABORTED records from
// RING_HEAD to RING_TAIL and keeps the halt, and an ABORTED record that fails again stops the
// sweep at its slot.
task automatic test_abort_record_error_halted();
  int unsigned bad = 4;
  int unsigned count = 10;
  $display("test abort while halted by a record error");
  setup_ring(4);
  u_mem.slverr_lo = CQ_BASE + 8 * bad;
  u_mem.slverr_hi = CQ_BASE + 8 * bad + 8;
  for (int i = 0; i < count; i++) begin
    logic [15:0] tag;
    jm_status_e status;
    tag = 16'(16'hA300 + i);
    status = (i < bad) ? STAT_DONE : STAT_ABORTED;
    case (i % 3)
      0: push_cmd(misc_cmd(OP_FENCE, tag), status);
      1: push_cmd(dma_cmd(OP_LOAD, tag, 64'h4_0000 + 512 * i, 512 * i, 500), status);
      default: push_cmd(dma_cmd(OP_STORE, tag, 64'h5_0000 + 512 * i, 512 * i, 500), status);
    endcase
  end
  doorbell();
  wait_idle();

  // up to three later records may have landed
  for (int s = bad + 1; s <= bad + 3; s++) begin
    for (int i = 0; i < 8; i++) u_mem.poke(CQ_BASE + 8 * s + i, 8'hFF);
  end
  rd_check(REG_RING_HEAD, bad);
  check_halt("record error before an abort", CAUSE_RECORD_SLVERR, bad, CQ_BASE + 8 * bad);

  // the record path still fails
  wr(REG_CTRL, 32'h3);
  wait_idle();
  rd_check(REG_STATUS, 32'h2);
  rd_check(REG_RING_HEAD, bad);
  rd_check(REG_ERR_CAUSE, 32'(CAUSE_RECORD_SLVERR));
  rd_check(REG_ERR_INDEX, bad);
  rd_check(REG_INT_STATUS, 32'h300);
  wr(REG_INT_STATUS, 32'h300);
  for (int s = 0; s < ring_slots(); s++) begin
    if (s >= bad && peek_record(s) !== '1) fail($sformatf("record at slot %0d after the second failure", s));
  end

  // the record path repaired, three more commands published while halted
  clear_windows();
  for (int i = 0; i < 3; i++) push_cmd(misc_cmd(OP_FENCE, 16'(16'hA310 + i)), STAT_ABORTED);
  doorbell();
  wr(REG_CTRL, 32'h3);
  wait_idle();
  check_records("abort while halted by a record error");
  rd_check(REG_RING_HEAD, count + 3);
  rd_check(REG_STATUS, 32'h2);
  rd_check(REG_ERR_CAUSE, 32'(CAUSE_RECORD_SLVERR));
  rd_check(REG_ERR_INDEX, bad);
  rd_check(REG_ERR_ADDR_LO, 32'(CQ_BASE + 8 * bad));
  rd_check(REG_INT_STATUS, 32'h200);
  wr(REG_INT_STATUS, 32'h200);

  // nothing aborted runs after CLEAR_ERROR
  clear_error();
  repeat (200) @(posedge clk);
  check_records("nothing runs after the abort");
  push_cmd(misc_cmd(OP_FENCE, 16'hA320), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("new work after the abort");
endtask

// An ABORT that lands in the drain of a failed record write, while later records still wait for
// their responses, acts as one that lands while halted.
task automatic test_abort_record_error_drain();
  int unsigned bad = 5;
  int unsigned count = 12;
  $display("test abort in the drain of a record error");
  setup_ring(4);
  u_mem.min_latency = 60;
  u_mem.max_latency = 60;
  u_mem.slverr_lo = CQ_BASE + 8 * bad;
  u_mem.slverr_hi = CQ_BASE + 8 * bad + 8;
  for (int i = 0; i < count; i++) begin
    push_cmd(sem_cmd(OP_SEM_WAIT, 16'(16'hA400 + i), 4, 0), (i < bad) ? STAT_DONE : STAT_ABORTED);
  end
  doorbell();
  while (!u_cmd.rec_failed) @(negedge clk);
  clear_windows();
  wr(REG_CTRL, 32'h3);
  if (abort_state != jm_cmd_pkg::CMD_DRAIN) fail("the ABORT write landed outside the drain");
  wait_idle();
  check_records("abort in the drain of a record error");
  rd_check(REG_RING_HEAD, count);
  rd_check(REG_STATUS, 32'h2);
  rd_check(REG_ERR_CAUSE, 32'(CAUSE_RECORD_SLVERR));
  rd_check(REG_ERR_INDEX, bad);
  rd_check(REG_ERR_ADDR_LO, 32'(CQ_BASE + 8 * bad));
  rd_check(REG_INT_STATUS, 32'h300);
  wr(REG_INT_STATUS, 32'h300);
  clear_error();
  repeat (200) @(posedge clk);
  check_records("nothing runs after the abort in the drain");
  restore_memory();
endtask

// A decode failure while an older store and an older matmul wait in their descriptor registers
// behind busy engines. Both stay offered through the stop and retire DONE.
task automatic test_stop_older_waiting();
  int unsigned bad_slot;
  int unsigned waited = 0;
  bit held = 1'b0;
  jm_cmd_mm_t second;
  $display("test failure behind descriptors waiting for busy engines");
  setup_ring(4);
  u_seq.min_delay = 1500;
  u_seq.max_delay = 2000;
  u_dma.min_delay = 1500;
  u_dma.max_delay = 2000;
  second = jm_cmd_mm_t'(mm_cmd(16'hA502, 16, 16, 16));
  second.c_addr = 48'(SPAD_BYTES / 2 + SPAD_BYTES / 8);
  push_cmd(mm_cmd(16'hA500, 16, 16, 16), STAT_DONE);
  push_cmd(dma_cmd(OP_LOAD, 16'hA501, 64'h4_0000, 3 * (SPAD_BYTES / 4), 64), STAT_DONE);
  push_cmd(second, STAT_DONE);
  push_cmd(dma_cmd(OP_STORE, 16'hA503, 64'h5_0000, 3 * (SPAD_BYTES / 4) + 4096, 64), STAT_DONE);
  bad_slot = sw_tail;
  push_cmd(misc_cmd(jm_opcode_e'(8'd9), 16'hA504), STAT_FAILED, CAUSE_OPCODE);
  push_cmd(misc_cmd(OP_FENCE, 16'hA505), STAT_CANCELLED);
  doorbell();
  while (!held && waited < 3000) begin
    @(posedge clk);
    held = u_cmd.ctl.stop && cmd_seq_mm_valid && cmd_dma_desc_valid && !cmd_eng_abort;
    waited++;
  end
  if (!held) fail("the store and the matmul never waited in their registers behind the failure");
  wait_idle();
  check_records("failure behind waiting descriptors");
  check_halt("failure behind waiting descriptors", CAUSE_OPCODE, bad_slot, 0);
  clear_error();
  u_seq.min_delay = 0;
  u_seq.max_delay = 60;
  u_dma.min_delay = 0;
  u_dma.max_delay = 40;
endtask

// ABORT writes that land at every cycle around the end of an abort and of an error drain. A
// second abort always covers the wait published before it. An abort after an error takes
// precedence unless HALTED was already set when it landed.
task automatic test_abort_landing();
  int unsigned landed[string];
  logic [31:0] status;
  logic [1:0] resp;
  string name;
  $display("test abort landing around the end of a drain");
  setup_ring(4);
  u_mem.min_latency = 0;
  u_mem.max_latency = 0;
  u_mem.ready_percent = 100;
  u_mem.respond_percent = 100;

  for (int delay = 0; delay < 16; delay++) begin
    push_cmd(sem_cmd(OP_SEM_WAIT, 16'(16'hA600 + delay), 10, 1), STAT_ABORTED);
    push_cmd(misc_cmd(OP_FENCE, 16'hA6F0), STAT_ABORTED);
    push_cmd(misc_cmd(OP_FENCE, 16'hA6F1), STAT_ABORTED);
    doorbell();
    repeat (40) @(posedge clk);
    wr(REG_CTRL, 32'h3);
    repeat (delay) @(negedge clk);
    push_cmd(sem_cmd(OP_SEM_WAIT, 16'hA6F2, 10, 1), STAT_ABORTED);
    doorbell();
    wr(REG_CTRL, 32'h3);
    name = $sformatf("second abort in state %0d", abort_state);
    landed[name] = landed.exists(name) ? landed[name] + 1 : 1;
    wait_idle();
    check_records($sformatf("second abort %0d cycles after the first", delay));
    rd_check(REG_STATUS, 0);
    rd_check(REG_INT_STATUS, 32'h200);
    wr(REG_INT_STATUS, 32'h200);
  end

  for (int delay = 0; delay < 20; delay++) begin
    int unsigned bad_slot;
    int unsigned tail;
    bit halted;
    jm_record_t record;
    bad_slot = sw_tail;
    push_cmd(misc_cmd(jm_opcode_e'(8'h66), 16'(16'hA700 + delay)), STAT_FAILED, CAUSE_OPCODE);
    doorbell();

    // the ABORT write begins a varying time around the response to the FAILED record
    while (!u_cmd.ctl.stop) @(negedge clk);
    u_mem.respond_percent = 0;
    push_cmd(sem_cmd(OP_SEM_WAIT, 16'hA7F0, 10, 1), STAT_ABORTED);
    tail = sw_tail;
    doorbell();
    fork
      begin
        repeat (delay) @(negedge clk);
        wr(REG_CTRL, 32'h3);
      end
      begin
        repeat (4) @(negedge clk);
        u_mem.respond_percent = 100;
      end
    join
    halted = abort_halted;
    name = halted ? "abort while halted" : $sformatf("abort after an error in state %0d", abort_state);
    landed[name] = landed.exists(name) ? landed[name] + 1 : 1;
    wait_idle();

    // a failing command whose record was not yet issued is aborted with the others
    record = jm_record_t'(peek_record(bad_slot));
    if (record.status === STAT_ABORTED) begin
      expects[0].status = STAT_ABORTED;
      expects[0].cause = CAUSE_NONE;
      expects[0].tag = 16'd0;
    end
    check_records($sformatf("abort %0d cycles after an error", delay));
    rd_check(REG_RING_HEAD, tail);
    reg_read(REG_STATUS, status, resp);
    if (status[1] !== halted)
      fail($sformatf("HALTED is %0d after an abort that landed with HALTED at %0d", status[1], halted));
    rd_check(REG_INT_STATUS, halted ? 32'h300 : 32'h200);
    wr(REG_INT_STATUS, 32'h300);
    if (halted) begin
      rd_check(REG_ERR_CAUSE, 32'(CAUSE_OPCODE));
      rd_check(REG_ERR_INDEX, bad_slot);
      clear_error();
    end
  end

  foreach (landed[key]) $display("  %s: %0d", key, landed[key]);
  if (!landed.exists($sformatf("second abort in state %0d", jm_cmd_pkg::CMD_FINISH)))
    fail("no second abort landed in the finish cycle of the first");
  if (!landed.exists($sformatf("abort after an error in state %0d", jm_cmd_pkg::CMD_FINISH)))
    fail("no abort landed in the finish cycle of an error drain");
  if (!landed.exists($sformatf("abort after an error in state %0d", jm_cmd_pkg::CMD_DRAIN)))
    fail("no abort landed in an error drain");
  if (!landed.exists("abort while halted")) fail("no abort landed after the halt");
  restore_memory();
endtask

// control state in the cycle in which a CLEAR_ERROR write lands
jm_cmd_pkg::jm_cmd_state_e clear_state;
bit clear_halted;
bit clear_aborting;
bit clear_beside_record_failure;

always @(posedge clk) begin
  if (regs_cmd_ctrl.clear_error) begin
    clear_state = u_cmd.ctl.state;
    clear_halted = cmd_regs_status.halted;
    clear_aborting = cmd_regs_status.aborting;
    clear_beside_record_failure = u_cmd.rec_failed;
  end
end

// An ABORT write and a second write close behind it. At gap 0 the second write is presented in
// the cycle after the ABORT response, the earliest the register slave takes it.
task automatic abort_then_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                                input int unsigned gap);
  bit aw_fire;
  bit w_fire;
  logic [1:0] resp;
  @(negedge clk);
  s_axil_awaddr  = REG_CTRL;
  s_axil_awvalid = 1'b1;
  s_axil_wdata   = 32'h3;
  s_axil_wstrb   = 4'hF;
  s_axil_wvalid  = 1'b1;
  s_axil_bready  = 1'b1;
  while (s_axil_awvalid || s_axil_wvalid) begin
    aw_fire = s_axil_awvalid && s_axil_awready;
    w_fire  = s_axil_wvalid && s_axil_wready;
    @(negedge clk);
    if (aw_fire) s_axil_awvalid = 1'b0;
    if (w_fire) s_axil_wvalid = 1'b0;
  end
  while (!s_axil_bvalid) @(negedge clk);
  if (s_axil_bresp !== AXI_RESP_OKAY) fail("ABORT write not answered OKAY");
  repeat (gap) @(negedge clk);
  reg_write(addr, data, 4'hF, resp);
  if (resp !== AXI_RESP_OKAY) fail($sformatf("write 0x%03h behind an ABORT resp %0d", addr, resp));
endtask

// halt by a decode failure, or by a failed record whose slot the abort then retires
task automatic halt_before_clear(input bit record_error, input logic [15:0] tag);
  int unsigned bad_slot;
  if (record_error) begin
    bad_slot = sw_tail;
    u_mem.slverr_lo = CQ_BASE + 8 * bad_slot;
    u_mem.slverr_hi = CQ_BASE + 8 * bad_slot + 8;
    push_cmd(misc_cmd(OP_FENCE, tag), STAT_ABORTED);
    doorbell();
    wait_idle();
    rd_check(REG_RING_HEAD, bad_slot);
    check_halt("record error before an abort", CAUSE_RECORD_SLVERR, bad_slot, CQ_BASE + 8 * bad_slot);
    clear_windows();
  end else begin
    push_cmd(misc_cmd(OP_FENCE, tag), STAT_DONE);
    bad_slot = sw_tail;
    push_cmd(misc_cmd(jm_opcode_e'(8'h33), tag + 16'd1), STAT_FAILED, CAUSE_OPCODE);
    push_cmd(misc_cmd(OP_FENCE, tag + 16'd2), STAT_CANCELLED);
    doorbell();
    wait_idle();
    check_records("decode failure before an abort");
    check_halt("decode failure before an abort", CAUSE_OPCODE, bad_slot, 0);
  end
endtask

// After a failed sweep step the engine can still be halted with a fence waiting. A second
// CLEAR_ERROR runs it, and its record is then poisoned so that the next step starts clean.
task automatic recover_after_clear();
  wr(REG_CTRL, 32'h5);
  wait_idle();
  poison_records();
  wr(REG_INT_STATUS, 32'h300);
endtask

function automatic void count_landing(ref int unsigned landed[string], input string name);
  landed[name] = landed.exists(name) ? landed[name] + 1 : 1;
endfunction

// CLEAR_ERROR written in every cycle of an abort that follows a halt, after a decode failure
// and after a record error. It must clear HALTED and the ERR registers for good, and a fence
// published after the abort must run without a second CLEAR_ERROR.
task automatic test_clear_during_abort();
  int unsigned landed[string];
  int unsigned failures_before;
  string kind;
  string name;
  $display("test clear error during an abort");
  setup_ring(4);
  u_mem.min_latency = 0;
  u_mem.max_latency = 0;
  u_mem.ready_percent = 100;
  u_mem.respond_percent = 100;

  for (int record_error = 0; record_error < 2; record_error++) begin
    bit after_abort = 1'b0;
    kind = record_error ? "record error" : "decode failure";
    failures_before = failures;
    for (int gap = 0; !after_abort && gap < 200; gap++) begin
      logic [15:0] tag;
      tag = 16'(16'hB000 + 16 * gap + 16'h1000 * record_error);
      halt_before_clear(record_error, tag);
      for (int i = 0; i < 6; i++) push_cmd(misc_cmd(OP_FENCE, tag + 16'(4 + i)), STAT_ABORTED);
      doorbell();
      repeat ($urandom_range(20)) @(negedge clk);
      abort_then_write(REG_CTRL, 32'h5, gap);
      if (!clear_halted) fail($sformatf("%s: CLEAR_ERROR at gap %0d landed without a halt", kind, gap));
      after_abort = !clear_aborting;
      name = after_abort ? $sformatf("%s, after the abort", kind) :
          $sformatf("%s, in state %0d", kind, clear_state);
      count_landing(landed, name);
      wait_idle();
      check_records($sformatf("%s, CLEAR_ERROR %0d cycles after the ABORT", kind, gap));
      rd_check(REG_STATUS, 0);
      rd_check(REG_ERR_CAUSE, 0);
      rd_check(REG_ERR_INDEX, 0);
      rd_check(REG_ERR_ADDR_LO, 0);
      rd_check(REG_ERR_ADDR_HI, 0);
      rd_check(REG_INT_STATUS, 32'h200);
      wr(REG_INT_STATUS, 32'h200);

      push_cmd(misc_cmd(OP_FENCE, tag + 16'd10), STAT_DONE);
      doorbell();
      wait_idle();
      check_records($sformatf("%s, fence after the abort with CLEAR_ERROR at %0d", kind, gap));
      if (failures != failures_before) begin
        recover_after_clear();
        break;
      end
    end
    if (!after_abort) fail($sformatf("%s: no CLEAR_ERROR landed after the abort", kind));
  end

  // an ABORTED record that fails after the CLEAR_ERROR halts with its own error
  begin
    bit in_finish = 1'b0;
    kind = "failed ABORTED record";
    failures_before = failures;
    for (int gap = 0; !in_finish && gap < 200; gap++) begin
      logic [15:0] tag;
      int unsigned failing_slot;
      tag = 16'(16'hD000 + 16 * gap);
      halt_before_clear(1'b0, tag);
      failing_slot = (sw_tail + 3) % ring_slots();
      u_mem.slverr_lo = CQ_BASE + 8 * failing_slot;
      u_mem.slverr_hi = CQ_BASE + 8 * failing_slot + 8;
      for (int i = 0; i < 6; i++) begin
        push_cmd(misc_cmd(OP_FENCE, tag + 16'(4 + i)), (i < 3) ? STAT_ABORTED : STAT_DONE);
      end
      doorbell();
      abort_then_write(REG_CTRL, 32'h5, gap);
      if (!clear_aborting) begin
        fail($sformatf("%s: CLEAR_ERROR at gap %0d landed after the abort", kind, gap));
        clear_windows();
        break;
      end
      in_finish = (clear_state == jm_cmd_pkg::CMD_FINISH);
      name = clear_beside_record_failure ? $sformatf("%s, beside the failure", kind) :
          $sformatf("%s, in state %0d", kind, clear_state);
      count_landing(landed, name);
      wait_idle();
      rd_check(REG_STATUS, 32'h2);
      rd_check(REG_RING_HEAD, failing_slot);
      rd_check(REG_ERR_CAUSE, 32'(CAUSE_RECORD_SLVERR));
      rd_check(REG_ERR_INDEX, failing_slot);
      rd_check(REG_ERR_ADDR_LO, 32'(CQ_BASE + 8 * failing_slot));
      rd_check(REG_INT_STATUS, 32'h300);
      wr(REG_INT_STATUS, 32'h300);
      if (peek_record(failing_slot) !== '1) fail($sformatf("%s: record at slot %0d", kind, failing_slot));

      // the record path repaired, the fences from the failed slot on run after CLEAR_ERROR
      clear_windows();
      clear_error();
      check_records($sformatf("%s, CLEAR_ERROR %0d cycles after the ABORT", kind, gap));
      if (failures != failures_before) begin
        recover_after_clear();
        break;
      end
    end
    if (!in_finish) fail($sformatf("%s: no CLEAR_ERROR landed in the finish cycle", kind));
  end

  foreach (landed[key]) $display("  %s: %0d", key, landed[key]);
  for (int record_error = 0; record_error < 2; record_error++) begin
    kind = record_error ? "record error" : "decode failure";
    for (int s = jm_cmd_pkg::CMD_DRAIN; s <= jm_cmd_pkg::CMD_FINISH; s++) begin
      if (!landed.exists($sformatf("%s, in state %0d", kind, s)))
        fail($sformatf("%s: no CLEAR_ERROR landed in state %0d of the abort", kind, s));
    end
  end
  if (!landed.exists("failed ABORTED record, beside the failure"))
    fail("no CLEAR_ERROR landed beside the failed ABORTED record");
  if (!landed.exists($sformatf("failed ABORTED record, in state %0d", jm_cmd_pkg::CMD_DRAIN)))
    fail("no CLEAR_ERROR landed in the drain ahead of the failed ABORTED record");
  restore_memory();
endtask
