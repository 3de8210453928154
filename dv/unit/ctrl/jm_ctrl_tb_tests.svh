localparam longint unsigned ERR_WINDOW = 48'h0000_7000_0000;
localparam longint unsigned SIGNAL_ADDR = 48'h0000_0003_0000;
localparam int unsigned STRB_BYTES = DATA_W / 8;

function automatic logic [31:0] peek_word(longint unsigned addr);
  logic [31:0] value;
  for (int i = 0; i < 4; i++) value[i*8+:8] = u_mem.peek(addr + i);
  return value;
endfunction

function automatic void clear_windows();
  u_mem.slverr_lo = 0;
  u_mem.slverr_hi = 0;
  u_mem.decerr_lo = 0;
  u_mem.decerr_hi = 0;
endfunction

task automatic check_halt(input string name, input jm_cause_e cause, input int unsigned index,
                          input longint unsigned addr);
  rd_check(REG_STATUS, 32'h2);
  rd_check(REG_ERR_CAUSE, 32'(cause));
  rd_check(REG_ERR_INDEX, index);
  rd_check(REG_ERR_ADDR_LO, 32'(addr));
  rd_check(REG_ERR_ADDR_HI, 32'(addr >> 32));
  rd_check(REG_INT_STATUS, 32'h100);
  wr(REG_INT_STATUS, 32'h100);
  if (failures != 0) $display("  after %s", name);
endtask

task automatic clear_error();
  wr(REG_CTRL, 32'h5);
  wait_idle();
  rd_check(REG_STATUS, 32'h0);
  rd_check(REG_ERR_CAUSE, 32'h0);
endtask

task automatic test_registers();
  logic [1:0] resp;
  $display("test registers");
  rd_check(REG_ID, JM_ID_VALUE);
  rd_check(REG_VERSION, JM_VERSION_VALUE);
  rd_check(REG_CONFIG0, {8'd0, 8'(jm_lanes(BUILD)), 8'(jm_array_dim(BUILD)), 8'(jm_array_dim(BUILD))
           });
  rd_check(REG_CONFIG1, {16'(DATA_W), 16'(SPAD_BYTES / 1024)});
  rd_check(REG_CTRL, 0);
  rd_check(REG_STATUS, 0);
  rd_check(REG_RING_SIZE, 1);
  rd_check(12'h018, 0, AXI_RESP_SLVERR);
  rd_check(12'h0C0, 0, AXI_RESP_SLVERR);
  rd_check(12'h081, 0, AXI_RESP_SLVERR);
  wr(12'h018, 1, AXI_RESP_SLVERR);
  wr(REG_RING_SIZE, 0, AXI_RESP_SLVERR);
  wr(REG_RING_SIZE, 17, AXI_RESP_SLVERR);
  rd_check(REG_RING_SIZE, 1);
  wr(REG_RING_SIZE, 2);
  wr(REG_RING_TAIL, 7);
  rd_check(REG_RING_TAIL, 3);
  wr(REG_RING_TAIL, 0);
  wr(REG_RING_BASE_LO, 32'hFFFF_FFFF);
  rd_check(REG_RING_BASE_LO, 32'hFFFF_FFC0);
  wr(REG_RING_BASE_HI, 32'hFFFF_FFFF);
  rd_check(REG_RING_BASE_HI, 32'h0000_FFFF);
  wr(REG_CQ_BASE_LO, 32'hFFFF_FFFF);
  rd_check(REG_CQ_BASE_LO, 32'hFFFF_FFF8);
  wr(REG_SEM_BASE + 12, 32'h1122_3344);
  reg_write(REG_SEM_BASE + 12, 32'hAABB_CCDD, 4'b0101, resp);
  rd_check(REG_SEM_BASE + 12, 32'h11BB_33DD);
  reg_write(REG_INT_ENABLE, 32'h3FF, 4'b0010, resp);
  rd_check(REG_INT_ENABLE, 32'h300);
  wr(REG_INT_ENABLE, 0);
  wr(REG_SEM_BASE + 12, 0);
  wr(REG_CTRL, 1);
  wr(REG_RING_BASE_LO, 0, AXI_RESP_SLVERR);
  rd_check(REG_RING_BASE_LO, 32'hFFFF_FFC0);
  wr(REG_RING_HEAD, 1, AXI_RESP_SLVERR);
  wr(REG_RING_SIZE, 4, AXI_RESP_SLVERR);
  wr(REG_CTRL, 0);
  rd_check(REG_CYCLES_HI, 0);
endtask

// a read issued without waiting for the response of the write before it
task automatic write_read_back(input logic [AXIL_ADDR_W-1:0] write_addr,
                               input logic [31:0] write_data,
                               input logic [AXIL_ADDR_W-1:0] read_addr,
                               input logic [31:0] expect_data, input int unsigned gap);
  bit aw_fire;
  bit w_fire;
  logic [31:0] data;
  logic [1:0] resp;
  @(negedge clk);
  s_axil_awaddr  = write_addr;
  s_axil_awvalid = 1'b1;
  s_axil_wdata   = write_data;
  s_axil_wstrb   = 4'hF;
  s_axil_wvalid  = 1'b1;
  s_axil_bready  = 1'b0;
  while (s_axil_awvalid || s_axil_wvalid) begin
    aw_fire = s_axil_awvalid && s_axil_awready;
    w_fire  = s_axil_wvalid && s_axil_wready;
    @(negedge clk);
    if (aw_fire) s_axil_awvalid = 1'b0;
    if (w_fire) s_axil_wvalid = 1'b0;
  end
  repeat (gap) @(negedge clk);
  s_axil_araddr  = read_addr;
  s_axil_arvalid = 1'b1;
  s_axil_rready  = 1'b1;
  while (!s_axil_arready) @(negedge clk);
  @(negedge clk);
  s_axil_arvalid = 1'b0;
  while (!s_axil_rvalid) @(negedge clk);
  data = s_axil_rdata;
  @(negedge clk);
  s_axil_rready = 1'b0;
  s_axil_bready = 1'b1;
  while (!s_axil_bvalid) @(negedge clk);
  resp = s_axil_bresp;
  @(negedge clk);
  s_axil_bready = 1'b0;
  if (resp !== AXI_RESP_OKAY) fail($sformatf("write 0x%03h resp %0d", write_addr, resp));
  if (data !== expect_data) begin
    fail($sformatf(
         "read 0x%03h %0d cycles after the write to 0x%03h = 0x%08h, expected 0x%08h",
         read_addr,
         gap,
         write_addr,
         data,
         expect_data
         ));
  end
endtask

task automatic test_register_order();
  $display("test register read after write");
  wr(REG_CTRL, 0);
  wait_idle();
  wr(REG_RING_SIZE, 4);
  for (int unsigned gap = 0; gap < 4; gap++) begin
    write_read_back(REG_SEM_BASE + 36, 32'hC0DE_0000 + gap, REG_SEM_BASE + 36, 32'hC0DE_0000 + gap,
                    gap);
    write_read_back(REG_RING_TAIL, 5 + gap, REG_RING_TAIL, 5 + gap, gap);
    write_read_back(REG_INT_ENABLE, 32'h155 << gap, REG_INT_ENABLE, (32'h155 << gap) & 32'h3FF, gap);
    write_read_back(REG_RING_HEAD, 9 + gap, REG_RING_HEAD, 9 + gap, gap);
  end

  // a RING_SIZE write moves RING_HEAD in the command processor too
  for (int unsigned gap = 0; gap < 4; gap++) begin
    wr(REG_RING_HEAD, 13 + gap);
    write_read_back(REG_RING_SIZE, 2, REG_RING_HEAD, (13 + gap) & 32'h3, gap);
    wr(REG_RING_SIZE, 4);
  end
  wr(REG_SEM_BASE + 36, 0);
  wr(REG_INT_ENABLE, 0);
  wr(REG_RING_HEAD, 0);
  wr(REG_RING_TAIL, 0);
endtask

task automatic test_basic();
  $display("test basic");
  setup_ring(4);
  push_cmd(dma_cmd(OP_LOAD, 16'h1001, 64'h4_0000, 0, 256), STAT_DONE);
  push_cmd(mm_cmd(16'h1002, 64, 64, 64), STAT_DONE);
  push_cmd(dma_cmd(OP_STORE, 16'h1003, 64'h5_0000, 0, 128, 2), STAT_DONE);
  push_cmd(sem_cmd(OP_SEM_SIGNAL, 16'h1004, 2, 5), STAT_DONE);
  push_cmd(sem_cmd(OP_SEM_WAIT, 16'h1005, 2, 5), STAT_DONE);
  push_cmd(misc_cmd(OP_FENCE, 16'h1006), STAT_DONE);
  push_cmd(misc_cmd(OP_INTERRUPT, 16'h1007, 3), STAT_DONE);
  push_cmd(sem_cmd(OP_SEM_SIGNAL, 16'h1008, 0, 32'hCAFE_F00D, 1, SIGNAL_ADDR + 4), STAT_DONE);
  push_cmd(dma_cmd(OP_LOAD, 16'h1009, 64'h4_1000, 64, 64), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("basic");
  rd_check(REG_RING_HEAD, sw_tail);
  rd_check(REG_SEM_BASE + 8, 5);
  if (peek_word(SIGNAL_ADDR + 4) !== 32'hCAFE_F00D) fail("signal write value");
  rd_check(REG_INT_STATUS, 32'h8);
  if (irq !== 1'b0) fail("irq without enable");
  wr(REG_INT_ENABLE, 32'h8);
  repeat (3) @(posedge clk);
  if (irq !== 1'b1) fail("irq not raised");
  wr(REG_INT_STATUS, 32'h8);
  repeat (3) @(posedge clk);
  if (irq !== 1'b0) fail("irq not cleared");
  rd_check(REG_INT_STATUS, 0);
  wr(REG_INT_ENABLE, 0);
endtask

task automatic test_wrap();
  $display("test wrap");
  setup_ring(2);
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < 3; i++) begin
      push_cmd(dma_cmd(OP_LOAD, 16'(16'h2000 + round * 4 + i), 64'h4_0000 + 64 * i, 0, 64),
               STAT_DONE);
    end
    doorbell();
    wait_idle();
    check_records("wrap");
  end
  setup_ring(6);
  for (int i = 0; i < 63; i++) begin
    push_cmd(misc_cmd(OP_FENCE, 16'(16'h2100 + i)), STAT_DONE);
  end
  doorbell();
  wait_idle();
  check_records("wrap burst");
endtask

// the memory answers 200 to 240 cycles after an address, longer than the stand-in takes to
// issue a limit's worth of bursts, so only the master holds the outstanding count down
task automatic test_outstanding();
  $display("test outstanding bursts");
  setup_ring(4);
  u_mem.min_latency = 200;
  u_mem.max_latency = 240;

  u_dma.bursts_per_job = 2 * AXI_MAX_READS;
  u_mem.reads_peak = u_mem.reads_outstanding;
  push_cmd(dma_cmd(OP_LOAD, 16'hB000, 64'h4_0000, 0, 64), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("read limit");
  if (u_mem.reads_peak != AXI_MAX_READS)
    fail($sformatf("%0d reads outstanding at most, limit %0d", u_mem.reads_peak, AXI_MAX_READS));

  u_dma.bursts_per_job = 2 * AXI_MAX_WRITES;
  u_mem.writes_peak = u_mem.writes_outstanding;
  push_cmd(dma_cmd(OP_STORE, 16'hB001, 64'h5_0000, 0, 64), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("write limit");
  if (u_mem.writes_peak != AXI_MAX_WRITES)
    fail($sformatf("%0d writes outstanding at most, limit %0d", u_mem.writes_peak, AXI_MAX_WRITES));

  u_dma.bursts_per_job = 1;
  u_mem.min_latency = 0;
  u_mem.max_latency = 20;
endtask

task automatic bad_command(input string name, input logic [CMD_BITS-1:0] data,
                           input jm_cause_e cause);
  int unsigned slot;
  push_cmd(dma_cmd(OP_LOAD, 16'h3000, 64'h4_0000, 0, 64), STAT_DONE);
  slot = sw_tail;
  push_cmd(data, STAT_FAILED, cause);
  push_cmd(dma_cmd(OP_LOAD, 16'h3002, 64'h4_0000, 0, 64), STAT_CANCELLED);
  push_cmd(misc_cmd(OP_FENCE, 16'h3003), STAT_CANCELLED);
  doorbell();
  wait_idle();
  check_records(name);
  check_halt(name, cause, slot, 0);
  clear_error();
endtask

task automatic test_decode();
  jm_cmd_dma_t dma;
  jm_cmd_mm_t  mm;
  jm_cmd_pp_t  pp;
  $display("test decode");
  setup_ring(4);
  bad_command("opcode 0", '0, CAUSE_OPCODE);
  bad_command("opcode 9", misc_cmd(jm_opcode_e'(8'd9), 16'h3001), CAUSE_OPCODE);
  dma = dma_cmd(OP_LOAD, 16'h3001, 64'h4_0000, 0, 64);
  dma.flags = 8'h01;
  bad_command("load flags", dma, CAUSE_FIELD);
  dma = dma_cmd(OP_LOAD, 16'h3001, 64'h4_0000, 0, 64);
  dma.reserved[23] = 8'h01;
  bad_command("load reserved", dma, CAUSE_FIELD);
  bad_command("row bytes zero", dma_cmd(OP_STORE, 16'h3001, 64'h4_0000, 0, 0), CAUSE_FIELD);
  bad_command("row bytes large", dma_cmd(OP_STORE, 16'h3001, 64'h4_0000, 0, SPAD_BYTES + 1),
              CAUSE_FIELD);
  bad_command("count zero", dma_cmd(OP_LOAD, 16'h3001, 64'h4_0000, 0, 64, 0), CAUSE_FIELD);
  bad_command("memory high", dma_cmd(OP_LOAD, 16'h3001, 64'h1_0000_0000_0000, 0, 64), CAUSE_FIELD);
  bad_command("memory extent", dma_cmd(OP_LOAD, 16'h3001, 64'hFFFF_FFFF_FFC0, 0, 65), CAUSE_FIELD);
  bad_command("spad stride", dma_cmd(OP_LOAD, 16'h3001, 64'h4_0000, 0, 64, 2, 1, SPAD_BYTES),
              CAUSE_FIELD);
  bad_command("spad extent", dma_cmd(OP_LOAD, 16'h3001, 64'h4_0000, SPAD_BYTES - 64, 64, 2, 1, 64),
              CAUSE_RANGE);
  bad_command("spad address", dma_cmd(OP_LOAD, 16'h3001, 64'h4_0000, SPAD_BYTES, 1), CAUSE_RANGE);
  mm = mm_cmd(16'h3001, 64, 64, 64);
  mm.a_fmt = FMT_E4M3;
  mm.b_fmt = FMT_E4M3;
  mm.out.out_fmt = OUT_INT32;
  bad_command("matmul fp8 to int32", mm, CAUSE_FIELD);
  mm = mm_cmd(16'h3001, 64, 64, 64);
  mm.a_fmt = FMT_E2M1;
  mm.b_fmt = FMT_E4M3;
  mm.out.out_fmt = OUT_FP32;
  bad_command("matmul fp4 with fp8", mm, CAUSE_FIELD);
  mm = mm_cmd(16'h3001, 64, 64, 64);
  mm.a_fmt = FMT_E4M3;
  bad_command("matmul int with fp", mm, CAUSE_FIELD);
  mm = mm_cmd(16'h3001, 64, 64, 64);
  mm.a_addr = 48'(LINE_BYTES / 2);
  bad_command("matmul misaligned", mm, CAUSE_FIELD);
  mm = mm_cmd(16'h3001, 64, 64, 64);
  mm.c_stride = 24'(LINE_BYTES);
  bad_command("matmul short stride", mm, CAUSE_FIELD);
  mm = mm_cmd(16'h3001, 64, 64, 64);
  mm.c_addr = 48'(SPAD_BYTES - LINE_BYTES);
  bad_command("matmul c extent", mm, CAUSE_RANGE);
  mm = mm_cmd(16'h3001, 64, 64, 64);
  mm.a_mem = 1'b1;
  mm.a_addr = 48'h4_0000;
  bad_command("matmul without staging", mm, CAUSE_FIELD);
  pp = '0;
  pp.opcode = 8'(OP_POSTPROC);
  pp.tag = 16'h3001;
  pp.row_max = 1'b1;
  pp.row_sum = 1'b1;
  pp.in_fmt = PP_IN_FP32;
  pp.out_fmt = OUT_FP32;
  bad_command("post-process max and sum", pp, CAUSE_FIELD);
  bad_command("fence vector", misc_cmd(OP_FENCE, 16'h3001, 1), CAUSE_FIELD);
  bad_command("wait mem_write", sem_cmd(OP_SEM_WAIT, 16'h3001, 1, 0, 1, SIGNAL_ADDR), CAUSE_FIELD);
  bad_command("signal misaligned", sem_cmd(OP_SEM_SIGNAL, 16'h3001, 1, 0, 1, SIGNAL_ADDR + 2),
              CAUSE_FIELD);
  bad_command("signal address", sem_cmd(OP_SEM_SIGNAL, 16'h3001, 1, 0, 0, SIGNAL_ADDR),
              CAUSE_FIELD);
endtask

task automatic test_halt_tail();
  int unsigned slot;
  logic [31:0] retired_before;
  logic [1:0] resp;
  $display("test halt tail");
  setup_ring(4);
  slot = sw_tail;
  push_cmd(misc_cmd(jm_opcode_e'(8'hFF), 16'h3100), STAT_FAILED, CAUSE_OPCODE);
  doorbell();
  wait_idle();
  check_records("halt");
  check_halt("halt", CAUSE_OPCODE, slot, 0);
  push_cmd(dma_cmd(OP_LOAD, 16'h3101, 64'h4_0000, 0, 64), STAT_DONE);
  push_cmd(misc_cmd(OP_INTERRUPT, 16'h3102, 7), STAT_DONE);
  doorbell();
  repeat (300) @(posedge clk);
  reg_read(REG_RETIRED, retired_before, resp);
  if (retired_before != expected_retired) fail("commands ran while halted");
  clear_error();
  check_records("after clear");
  rd_check(REG_INT_STATUS, 32'h80);
  wr(REG_INT_STATUS, 32'h80);
endtask

task automatic test_engine_errors();
  int unsigned slot;
  longint unsigned addr;
  $display("test engine errors");
  setup_ring(4);
  u_mem.slverr_lo = ERR_WINDOW;
  u_mem.slverr_hi = ERR_WINDOW + 4096;
  addr = (ERR_WINDOW + 64) & ~longint'(STRB_BYTES - 1);
  push_cmd(mm_cmd(16'h4000, 16, 16, 16), STAT_DONE);
  slot = sw_tail;
  push_cmd(dma_cmd(OP_LOAD, 16'h4001, ERR_WINDOW + 64, 0, 64), STAT_FAILED, CAUSE_READ_SLVERR);
  push_cmd(mm_cmd(16'h4002, 16, 16, 16), STAT_CANCELLED);
  doorbell();
  wait_idle();
  check_records("read error");
  check_halt("read error", CAUSE_READ_SLVERR, slot, addr);
  clear_error();
  clear_windows();
  u_mem.decerr_lo = ERR_WINDOW;
  u_mem.decerr_hi = ERR_WINDOW + 4096;
  slot = sw_tail;
  push_cmd(dma_cmd(OP_STORE, 16'h4003, ERR_WINDOW, 0, 64), STAT_FAILED, CAUSE_WRITE_DECERR);
  push_cmd(misc_cmd(OP_FENCE, 16'h4004), STAT_CANCELLED);
  doorbell();
  wait_idle();
  check_records("write error");
  check_halt("write error", CAUSE_WRITE_DECERR, slot, ERR_WINDOW);
  clear_error();
  slot = sw_tail;
  push_cmd(sem_cmd(OP_SEM_SIGNAL, 16'h4005, 0, 1, 1, ERR_WINDOW + 8), STAT_FAILED,
           CAUSE_WRITE_DECERR);
  push_cmd(misc_cmd(OP_FENCE, 16'h4006), STAT_CANCELLED);
  doorbell();
  wait_idle();
  check_records("signal error");
  check_halt("signal error", CAUSE_WRITE_DECERR, slot, ERR_WINDOW + 8);
  clear_error();
  clear_windows();
endtask

task automatic test_fetch_error();
  int unsigned slot;
  $display("test fetch error");
  setup_ring(4);
  push_cmd(misc_cmd(OP_FENCE, 16'h5000), STAT_DONE);
  push_cmd(misc_cmd(OP_FENCE, 16'h5001), STAT_DONE);
  slot = sw_tail;
  push_cmd(misc_cmd(OP_FENCE, 16'h5002), STAT_FAILED, CAUSE_FETCH_SLVERR);
  push_cmd(misc_cmd(OP_FENCE, 16'h5003), STAT_CANCELLED);
  u_mem.slverr_lo = RING_BASE + 64 * slot;
  u_mem.slverr_hi = RING_BASE + 64 * slot + 64;
  doorbell();
  wait_idle();
  check_records("fetch error");
  check_halt("fetch error", CAUSE_FETCH_SLVERR, slot, RING_BASE + 64 * slot);
  clear_windows();
  clear_error();
endtask

task automatic test_record_error();
  $display("test record error");
  setup_ring(4);
  u_mem.slverr_lo = CQ_BASE + 8;
  u_mem.slverr_hi = CQ_BASE + 16;
  push_cmd(misc_cmd(OP_FENCE, 16'h6000), STAT_DONE);
  push_cmd(dma_cmd(OP_LOAD, 16'h6001, 64'h4_0000, 0, 64), STAT_DONE);
  push_cmd(misc_cmd(OP_FENCE, 16'h6002), STAT_DONE);
  doorbell();
  wait_idle();
  begin
    expect_t later[$];
    jm_record_t record;
    later   = expects[1:2];
    expects = expects[0:0];
    // the fence behind the failed record can write its record before the failure is known, and
    // the interface allows it to land
    if (peek_record(2) !== '1) begin
      record = jm_record_t'(peek_record(2));
      $display("  the record of the fence in slot 2 landed");
      if (record.slot !== 16'd2 || record.tag !== 16'h6002 || record.status !== STAT_DONE ||
          record.cause !== CAUSE_NONE || record.reserved !== 16'd0)
        fail($sformatf("record error: slot 2 record %0h", peek_record(2)));
      for (int i = 0; i < 8; i++) u_mem.poke(CQ_BASE + 16 + i, 8'hFF);
    end
    check_records("record error");
    check_halt("record error", CAUSE_RECORD_SLVERR, 1, CQ_BASE + 8);
    rd_check(REG_RING_HEAD, 1);
    clear_windows();
    expects = later;
  end
  clear_error();
  check_records("record error resume");
endtask

task automatic test_abort();
  $display("test abort");
  setup_ring(4);
  wr(REG_CTRL, 32'h3);
  wait_idle();
  rd_check(REG_INT_STATUS, 32'h200);
  wr(REG_INT_STATUS, 32'h200);

  // keep the matmul running past the abort below
  u_seq.min_delay = 1000;
  u_seq.max_delay = 5000;
  push_cmd(misc_cmd(OP_FENCE, 16'h7000), STAT_DONE);
  push_cmd(mm_cmd(16'h7001, 16, 16, 16), STAT_ABORTED);
  push_cmd(dma_cmd(OP_LOAD, 16'h7002, 64'h4_0000, 0, 64), STAT_ABORTED);
  push_cmd(misc_cmd(OP_INTERRUPT, 16'h7003, 1), STAT_ABORTED);
  doorbell();
  repeat (400) @(posedge clk);
  wr(REG_CTRL, 32'h3);
  wait_idle();
  check_records("abort");
  rd_check(REG_INT_STATUS, 32'h200);
  rd_check(REG_STATUS, 0);
  wr(REG_INT_STATUS, 32'h200);
  u_seq.min_delay = 0;
  u_seq.max_delay = 60;
  push_cmd(mm_cmd(16'h7004, 16, 16, 16), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("after abort");
  u_seq.min_delay = 1000;
  u_seq.max_delay = 5000;
  push_cmd(misc_cmd(jm_opcode_e'(8'h0), 16'h7005), STAT_ABORTED);
  push_cmd(misc_cmd(OP_FENCE, 16'h7006), STAT_ABORTED);
  doorbell();
  wr(REG_CTRL, 32'h3);
  wait_idle();
  check_records("abort running");
  rd_check(REG_INT_STATUS, 32'h200);
  wr(REG_INT_STATUS, 32'h200);
  u_seq.min_delay = 0;
  u_seq.max_delay = 60;
endtask

task automatic test_sem_wait();
  logic [31:0] status;
  logic [ 1:0] resp;
  $display("test semaphore wait");
  setup_ring(4);
  wr(REG_SEM_BASE + 20, 1);
  push_cmd(sem_cmd(OP_SEM_WAIT, 16'h8000, 5, 3), STAT_DONE);
  push_cmd(misc_cmd(OP_INTERRUPT, 16'h8001, 0), STAT_DONE);
  push_cmd(sem_cmd(OP_SEM_SIGNAL, 16'h8002, 5, 32'hFFFF_FFFF), STAT_DONE);
  doorbell();
  repeat (300) @(posedge clk);
  reg_read(REG_STATUS, status, resp);
  if (status[0] !== 1'b1) fail("wait did not block");
  rd_check(REG_RETIRED, expected_retired);
  wr(REG_SEM_BASE + 20, 3);
  wait_idle();
  check_records("semaphore wait");
  rd_check(REG_SEM_BASE + 20, 2);
  rd_check(REG_INT_STATUS, 1);
  wr(REG_INT_STATUS, 1);
endtask

// ring size refused while disabled and busy, then shrunk below both pointers while idle
task automatic test_ring_shrink();
  $display("test ring size change");
  setup_ring(4);
  push_cmd(sem_cmd(OP_SEM_WAIT, 16'hF000, 8, 1), STAT_DONE);
  for (int i = 1; i < 14; i++) push_cmd(misc_cmd(OP_FENCE, 16'(16'hF000 + i)), STAT_DONE);
  doorbell();
  repeat (300) @(posedge clk);
  wr(REG_CTRL, 0);
  wr(REG_RING_SIZE, 2, AXI_RESP_SLVERR);
  rd_check(REG_RING_SIZE, 4);
  wr(REG_CTRL, 1);
  wr(REG_SEM_BASE + 32, 1);
  wait_idle();
  check_records("ring size while busy");
  rd_check(REG_RING_HEAD, 14);

  // 14 masked to a ring of 4 slots
  wr(REG_CTRL, 0);
  wr(REG_RING_SIZE, 2);
  rd_check(REG_RING_HEAD, 2);
  rd_check(REG_RING_TAIL, 2);
  wr(REG_RING_HEAD, 18);
  rd_check(REG_RING_HEAD, 2);
  ring_log2 = 2;
  sw_tail = 2;
  poison_records();
  wr(REG_CTRL, 1);
  push_cmd(misc_cmd(OP_FENCE, 16'hF100), STAT_DONE);
  push_cmd(sem_cmd(OP_SEM_SIGNAL, 16'hF101, 8, 1), STAT_DONE);
  push_cmd(misc_cmd(OP_FENCE, 16'hF102), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("shrunk ring");
  rd_check(REG_RING_HEAD, 1);
  rd_check(REG_SEM_BASE + 32, 2);
  wr(REG_SEM_BASE + 32, 0);
endtask

// signal adds that land in the cycle in which a partial semaphore write is taken
int unsigned sem_race_hits = 0;

always @(posedge clk) begin
  if (u_regs.write_fire && (u_regs.aw_addr_q == REG_SEM_BASE + 24) && u_cmd.sem_add) begin
    sem_race_hits++;
  end
end

task automatic test_sem_strobe_race();
  logic [1:0] resp;
  int unsigned hits_before;
  int unsigned failures_before;
  int unsigned min_latency;
  int unsigned max_latency;
  int unsigned ready_percent;
  int unsigned respond_percent;
  $display("test partial semaphore write beside a signal add");
  min_latency = u_mem.min_latency;
  max_latency = u_mem.max_latency;
  ready_percent = u_mem.ready_percent;
  respond_percent = u_mem.respond_percent;
  u_mem.min_latency = 4;
  u_mem.max_latency = 4;
  u_mem.ready_percent = 100;
  u_mem.respond_percent = 100;
  hits_before = sem_race_hits;
  failures_before = failures;
  setup_ring(4);
  for (int unsigned delay = 0; delay < 48; delay++) begin
    wr(REG_SEM_BASE + 24, 32'h0000_00FF);
    wr(REG_SEM_BASE + 28, 0);
    push_cmd(sem_cmd(OP_SEM_WAIT, 16'(16'h9000 + delay), 7, 1), STAT_DONE);
    push_cmd(sem_cmd(OP_SEM_SIGNAL, 16'(16'h9100 + delay), 6, 1), STAT_DONE);
    doorbell();
    repeat (100) @(posedge clk);
    wr(REG_SEM_BASE + 28, 1);
    repeat (delay) @(negedge clk);
    // the add carries into byte 1, and byte 3 alone is written, so either order gives 0x100
    reg_write(REG_SEM_BASE + 24, 32'h0000_0000, 4'b1000, resp);
    wait_idle();
    check_records("partial semaphore write");
    rd_check(REG_SEM_BASE + 24, 32'h0000_0100);
    if (failures != failures_before) begin
      $display("  after a delay of %0d cycles", delay);
      break;
    end
  end
  if (sem_race_hits == hits_before) fail("no signal add landed beside a semaphore write");
  wr(REG_SEM_BASE + 24, 0);
  wr(REG_SEM_BASE + 28, 0);
  u_mem.min_latency = min_latency;
  u_mem.max_latency = max_latency;
  u_mem.ready_percent = ready_percent;
  u_mem.respond_percent = respond_percent;
endtask

task automatic test_random(input int unsigned count);
  $display("test random, %0d commands", count);
  setup_ring(5);
  for (int n = 0; n < count;) begin
    int unsigned batch;
    batch = 1 + $urandom_range(20);
    // software keeps one slot free and never overwrites an unretired slot
    if (batch > ring_slots() - 1 - expects.size()) batch = ring_slots() - 1 - expects.size();
    for (int i = 0; i < batch; i++) begin
      logic [15:0] tag;
      tag = 16'($urandom);
      case ($urandom_range(
          6
      ))
        0: push_cmd(dma_cmd(OP_LOAD, tag, 64'h4_0000 + 64 * $urandom_range(255), 0, 64), STAT_DONE);
        1:
        push_cmd(dma_cmd(OP_STORE, tag, 64'h5_0000 + 64 * $urandom_range(255), 0, 64), STAT_DONE);
        2:
        push_cmd(mm_cmd(
                 tag, 1 + $urandom_range(127), 1 + $urandom_range(127), 1 + $urandom_range(127)),
                 STAT_DONE);
        3: push_cmd(misc_cmd(OP_FENCE, tag), STAT_DONE);
        4: push_cmd(sem_cmd(OP_SEM_WAIT, tag, 9, 0), STAT_DONE);
        5: push_cmd(sem_cmd(OP_SEM_SIGNAL, tag, 9, 1), STAT_DONE);
        default:
        push_cmd(sem_cmd(OP_SEM_SIGNAL, tag, 0, 32'(n), 1, SIGNAL_ADDR + 4 * i), STAT_DONE);
      endcase
      n++;
      if (n == count) break;
    end
    if (expects.size() >= ring_slots() - 8 || n == count) begin
      doorbell();
      wait_idle();
      check_records("random");
    end else if ($urandom_range(1)) begin
      doorbell();
    end
  end
endtask

task automatic test_abort_error();
  $display("test abort during an error drain");
  setup_ring(4);

  // keep the matmul running past the abort below
  u_seq.min_delay = 1000;
  u_seq.max_delay = 3000;
  push_cmd(mm_cmd(16'h9000, 16, 16, 16), STAT_ABORTED);
  push_cmd(misc_cmd(jm_opcode_e'(8'h0), 16'h9001), STAT_ABORTED);
  push_cmd(misc_cmd(OP_FENCE, 16'h9002), STAT_ABORTED);
  doorbell();
  repeat (300) @(posedge clk);
  wr(REG_CTRL, 32'h3);
  wait_idle();
  u_seq.min_delay = 0;
  u_seq.max_delay = 60;
  check_records("abort during error");
  rd_check(REG_STATUS, 0);
  rd_check(REG_ERR_CAUSE, 0);
  rd_check(REG_INT_STATUS, 32'h200);
  wr(REG_INT_STATUS, 32'h200);
  push_cmd(misc_cmd(OP_FENCE, 16'h9003), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("after abort during error");
endtask

// random loads, stores, matmuls and post-processes over a few scratchpad areas, so that some
// pairs conflict and others run together
task automatic test_concurrent(input int unsigned count);
  longint unsigned overlap_before;
  longint unsigned wait_before;
  $display("test concurrent dispatch, %0d commands", count);
  setup_ring(5);
  overlap_before = overlap_cycles;
  wait_before = grant_wait_cycles;
  u_pp.max_delay = 200;
  u_seq.max_delay = 200;
  for (int n = 0; n < count;) begin
    int unsigned batch;
    batch = 1 + $urandom_range(24);
    if (batch > ring_slots() - 1 - expects.size()) batch = ring_slots() - 1 - expects.size();
    for (int i = 0; i < batch && n < count; i++, n++) begin
      logic [15:0] tag;
      int unsigned area;
      int unsigned spad;
      tag  = 16'($urandom);
      area = $urandom_range(3);
      spad = area * (SPAD_BYTES / 4) + LINE_BYTES * $urandom_range(7);
      case ($urandom_range(5))
        0, 1: push_cmd(dma_cmd(OP_LOAD, tag, 64'h4_0000 + 64 * $urandom_range(255), spad,
                               64 * (1 + $urandom_range(3))), STAT_DONE);
        2: push_cmd(dma_cmd(OP_STORE, tag, 64'h5_0000 + 64 * $urandom_range(255), spad,
                            64 * (1 + $urandom_range(3))), STAT_DONE);
        3, 4: push_cmd(mm_cmd(tag, 1 + $urandom_range(31), 1 + $urandom_range(31),
                              1 + $urandom_range(31)), STAT_DONE);
        default: push_cmd(pp_cmd(tag, SPAD_BYTES / 2, spad, 1 + $urandom_range(7),
                                 1 + $urandom_range(31)), STAT_DONE);
      endcase
    end
    doorbell();
    if (expects.size() >= ring_slots() - 8 || n == count) begin
      wait_idle();
      check_records("concurrent");
    end
  end
  u_pp.max_delay = 60;
  u_seq.max_delay = 60;
  $display("  %0d cycles with two engines busy, %0d cycles with a head waiting for its grant",
           overlap_cycles - overlap_before, grant_wait_cycles - wait_before);
  if (overlap_cycles == overlap_before) fail("no two engines ever ran at once");
  if (grant_wait_cycles == wait_before) fail("no queue head ever waited for its grant");
endtask

// DR-14, a long matmul and a younger independent load that fails while the matmul runs
task automatic test_dr14();
  int unsigned slot;
  bit seq_busy_at_error;
  $display("test younger error beside a running matmul");
  setup_ring(4);
  u_seq.min_delay = 1500;
  u_seq.max_delay = 2000;
  u_mem.slverr_lo = ERR_WINDOW;
  u_mem.slverr_hi = ERR_WINDOW + 4096;
  push_cmd(mm_cmd(16'hB000, 16, 16, 16), STAT_DONE);
  slot = sw_tail;
  push_cmd(dma_cmd(OP_LOAD, 16'hB001, ERR_WINDOW, 3 * (SPAD_BYTES / 4), 64), STAT_FAILED,
           CAUSE_READ_SLVERR);
  push_cmd(dma_cmd(OP_LOAD, 16'hB002, 64'h4_0000, 3 * (SPAD_BYTES / 4) + 1024, 64),
           STAT_CANCELLED);
  push_cmd(mm_cmd(16'hB003, 16, 16, 16), STAT_CANCELLED);
  doorbell();
  seq_busy_at_error = 1'b0;
  fork
    begin
      do @(posedge clk); while (!(dma_cmd_done_valid && dma_cmd_done.error));
      seq_busy_at_error = u_seq.busy;
    end
  join_none
  wait_idle();
  disable fork;
  if (!seq_busy_at_error) fail("load error did not arrive while the matmul ran");
  check_records("younger error");
  check_halt("younger error", CAUSE_READ_SLVERR, slot, ERR_WINDOW);
  clear_windows();
  clear_error();
  u_seq.min_delay = 0;
  u_seq.max_delay = 60;
endtask

// DR-3, a matmul waits for a load into its A operand and the load fails
task automatic test_dr3();
  int unsigned load_slot;
  int unsigned mm_slot;
  $display("test failing load with a waiting matmul");
  setup_ring(4);
  u_mem.decerr_lo = ERR_WINDOW;
  u_mem.decerr_hi = ERR_WINDOW + 4096;
  load_slot = sw_tail;
  push_cmd(dma_cmd(OP_LOAD, 16'hC000, ERR_WINDOW, 0, 64), STAT_FAILED, CAUSE_READ_DECERR);
  mm_slot = sw_tail;
  push_cmd(mm_cmd(16'hC001, 16, 16, 16), STAT_CANCELLED);
  push_cmd(sem_cmd(OP_SEM_WAIT, 16'hC002, 3, 1), STAT_CANCELLED);
  doorbell();
  wait_idle();
  if (commands[mm_slot].dispatched) fail("the waiting matmul reached the sequencer");
  check_records("failing load with a waiter");
  check_halt("failing load with a waiter", CAUSE_READ_DECERR, load_slot, ERR_WINDOW);
  clear_windows();
  clear_error();
endtask

// records of commands that retire at once are written several at a time
task automatic test_records_pipelined();
  longint unsigned start;
  longint unsigned elapsed;
  int unsigned count = 24;
  int unsigned latency = 150;
  $display("test pipelined records");
  setup_ring(5);
  u_mem.min_latency = latency;
  u_mem.max_latency = latency;
  u_mem.writes_peak = 0;
  for (int i = 0; i < count; i++) push_cmd(sem_cmd(OP_SEM_WAIT, 16'(16'hD000 + i), 4, 0), STAT_DONE);
  start = cycles;
  doorbell();
  wait_idle();
  elapsed = cycles - start;
  check_records("pipelined records");
  $display("  %0d waits in %0d cycles at latency %0d, %0d writes outstanding at most", count,
           elapsed, latency, u_mem.writes_peak);
  if (u_mem.writes_peak < 2) fail("records never overlapped");
  if (u_mem.writes_peak > 4) fail($sformatf("%0d record writes outstanding", u_mem.writes_peak));
  if (elapsed > count * latency / 2) fail($sformatf("%0d records took %0d cycles", count, elapsed));
  u_mem.min_latency = 0;
  u_mem.max_latency = 20;
endtask

// a ring of waits on a zero semaphore or of fences, issued back to back, in cycles per command
task automatic issue_ring(input bit fences, input logic [15:0] tag_base, output real per_command);
  longint unsigned first = 0;
  longint unsigned last = 0;
  int unsigned issued = 0;
  int unsigned count = 200;
  string name = "waits";
  if (fences) name = "fences";
  for (int i = 0; i < count; i++) begin
    if (fences) push_cmd(misc_cmd(OP_FENCE, tag_base + 16'(i)), STAT_DONE);
    else push_cmd(sem_cmd(OP_SEM_WAIT, tag_base + 16'(i), 4, 0), STAT_DONE);
  end
  doorbell();
  while (issued < count) begin
    @(negedge clk);
    if (u_cmd.dec_valid && u_cmd.dec_ready) begin
      if (issued == 0) first = cycles;
      last = cycles;
      issued++;
    end
  end
  wait_idle();
  check_records({name, " rate"});
  per_command = real'(last - first) / real'(count - 1);
  $display("  %0d %s issued in %0d cycles at latency %0d, %0.2f cycles per command", count, name,
           last - first + 1, u_mem.min_latency, per_command);
endtask

// With a memory that takes and answers every request at once, waits and fences are issued at
// the rate of fetch, decode and the record writer. A fence does not wait for the records of the
// commands before it. The same rings at one cycle of memory latency are printed only.
task automatic test_issue_rate();
  real per_command;
  real allowed;
  $display("test issue rate");
  setup_ring(8);
  u_mem.min_latency = 0;
  u_mem.max_latency = 0;
  u_mem.ready_percent = 100;
  u_mem.respond_percent = 100;
  allowed = (BUILD == JM_BUILD_LARGE) ? 1.0 : 4.0;
  issue_ring(1'b0, 16'hF000, per_command);
  if (per_command > allowed)
    fail($sformatf("waits at %0.2f cycles per command, above the %0.0f of the specification",
                   per_command, allowed));
  issue_ring(1'b1, 16'hF400, per_command);
  if (per_command > allowed)
    fail($sformatf("fences at %0.2f cycles per command, above the %0.0f of the specification",
                   per_command, allowed));

  u_mem.min_latency = 1;
  u_mem.max_latency = 1;
  issue_ring(1'b0, 16'hF100, per_command);
  issue_ring(1'b1, 16'hF500, per_command);

  u_mem.min_latency = 0;
  u_mem.ready_percent = 70;
  u_mem.respond_percent = 80;
  u_mem.max_latency = 20;
endtask

// a failed record with later records in flight: up to three of them may land, the head stops at
// the failed slot, and after CLEAR_ERROR the commands from there run again and write their
// records again
task automatic test_record_error_pipelined();
  int unsigned count = 12;
  int unsigned bad = 5;
  int unsigned landed = 0;
  expect_t all[$];
  $display("test record error with records in flight");
  setup_ring(4);
  u_mem.min_latency = 40;
  u_mem.max_latency = 40;
  u_mem.slverr_lo = CQ_BASE + 8 * bad;
  u_mem.slverr_hi = CQ_BASE + 8 * bad + 8;
  for (int i = 0; i < count; i++) push_cmd(sem_cmd(OP_SEM_WAIT, 16'(16'hE000 + i), 4, 0), STAT_DONE);
  doorbell();
  wait_idle();
  all = expects;
  for (int i = 0; i < count; i++) begin
    jm_record_t record;
    record = jm_record_t'(peek_record(all[i].slot));
    if (i < bad) begin
      if (record.status !== STAT_DONE || record.tag !== all[i].tag)
        fail($sformatf("record error: slot %0d record missing", i));
    end else if (i == bad) begin
      if (peek_record(all[i].slot) !== '1) fail("record error: the failed record landed");
    end else if (peek_record(all[i].slot) !== '1) begin
      landed++;
      if (i > bad + 3) fail($sformatf("record error: slot %0d written beyond the failed slot + 3", i));
      if (record.slot !== 16'(all[i].slot) || record.status !== STAT_DONE ||
          record.tag !== all[i].tag)
        fail($sformatf("record error: slot %0d record %0h", i, peek_record(all[i].slot)));
    end
  end
  $display("  %0d records after the failed one landed", landed);
  expected_retired += bad;
  rd_check(REG_RETIRED, expected_retired);
  rd_check(REG_RING_HEAD, bad);
  check_halt("record error in flight", CAUSE_RECORD_SLVERR, bad, CQ_BASE + 8 * bad);
  clear_windows();
  u_mem.min_latency = 0;
  u_mem.max_latency = 20;
  expects = all[bad:count-1];
  poison_records();
  clear_error();
  check_records("record error in flight resume");
endtask

// abort while the DMA, the sequencer and the post-processor each hold a command
task automatic test_abort_every_engine();
  int unsigned waited = 0;
  $display("test abort with every engine busy");
  setup_ring(4);
  u_seq.min_delay = 3000;
  u_seq.max_delay = 4000;
  u_pp.min_delay = 3000;
  u_pp.max_delay = 4000;
  u_dma.max_delay = 4000;
  push_cmd(mm_cmd(16'hF000, 16, 16, 16), STAT_ABORTED);
  push_cmd(pp_cmd(16'hF001, 3 * (SPAD_BYTES / 4), 3 * (SPAD_BYTES / 4) + 4096, 4, 16), STAT_ABORTED);
  push_cmd(dma_cmd(OP_LOAD, 16'hF002, 64'h4_0000, 3 * (SPAD_BYTES / 4) + 8192, 64), STAT_ABORTED);
  push_cmd(dma_cmd(OP_LOAD, 16'hF003, 64'h4_0000, 0, 64), STAT_ABORTED);
  push_cmd(misc_cmd(OP_FENCE, 16'hF004), STAT_ABORTED);
  doorbell();
  while (!(u_seq.busy && u_pp.busy && !dma_cmd_idle) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (waited == 2000) fail("the three engines were never busy together");
  wr(REG_CTRL, 32'h3);
  wait_idle();
  check_records("abort with every engine busy");
  rd_check(REG_INT_STATUS, 32'h200);
  rd_check(REG_STATUS, 0);
  wr(REG_INT_STATUS, 32'h200);
  u_seq.min_delay = 0;
  u_seq.max_delay = 60;
  u_pp.min_delay = 0;
  u_pp.max_delay = 60;
  u_dma.max_delay = 40;
  push_cmd(mm_cmd(16'hF005, 16, 16, 16), STAT_DONE);
  push_cmd(pp_cmd(16'hF006, 3 * (SPAD_BYTES / 4), 3 * (SPAD_BYTES / 4) + 4096, 4, 16), STAT_DONE);
  doorbell();
  wait_idle();
  check_records("after abort with every engine busy");
endtask

// A post-process waits in its queue's output register behind a running one while a younger
// command fails decode. The waiting one takes the last retirement id and the failure id 0, so
// only an age compare sees that it is older than the stop point.
task automatic test_stop_wrap();
  int unsigned older_slot;
  int unsigned bad_slot;
  int unsigned waited = 0;
  bit wrapped = 1'b0;
  logic [CMD_ID_W-1:0] fillers;
  $display("test stop point across the retirement id wrap");
  setup_ring(4);
  u_pp.min_delay = 1000;
  u_pp.max_delay = 1500;
  fillers = CMD_ID_W'(-2) - u_cmd.rq_wr;
  for (int i = 0; i < int'(fillers); i++) begin
    push_cmd(sem_cmd(OP_SEM_WAIT, 16'(16'hE100 + i), 4, 0), STAT_DONE);
  end
  push_cmd(pp_cmd(16'hE000, 3 * (SPAD_BYTES / 4), 3 * (SPAD_BYTES / 4) + 1024, 4, 16), STAT_DONE);
  older_slot = sw_tail;
  push_cmd(pp_cmd(16'hE001, 3 * (SPAD_BYTES / 4) + 2048, 3 * (SPAD_BYTES / 4) + 3072, 4, 16),
           STAT_DONE);
  bad_slot = sw_tail;
  push_cmd(misc_cmd(jm_opcode_e'(8'd9), 16'hE002), STAT_FAILED, CAUSE_OPCODE);
  push_cmd(misc_cmd(OP_FENCE, 16'hE003), STAT_CANCELLED);
  doorbell();
  while (!commands[older_slot].dispatched && waited < 4000) begin
    @(posedge clk);
    if (u_cmd.ctl.stop && u_cmd.ctl.stop_id == '0 && u_cmd.u_pp_queue.out_valid_q &&
        u_cmd.u_pp_queue.out_id == '1) begin
      wrapped = 1'b1;
    end
    waited++;
  end
  if (!wrapped) fail("the stop point never stood at id 0 with the last id waiting for its engine");
  if (!commands[older_slot].dispatched) fail("the post-process ahead of the failure was withdrawn");
  wait_idle();
  check_records("stop point across the id wrap");
  check_halt("stop point across the id wrap", CAUSE_OPCODE, bad_slot, 0);
  clear_error();
  u_pp.min_delay = 0;
  u_pp.max_delay = 60;
endtask

task automatic test_reset();
  $display("test reset under traffic");
  setup_ring(4);
  u_seq.max_delay = 400;
  for (int i = 0; i < 10; i++) begin
    push_cmd(mm_cmd(16'(16'hA000 + i), 16, 16, 16), STAT_DONE);
  end
  doorbell();
  repeat (500) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (2) @(negedge clk);
  if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
      m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0 || m_axi_arvalid !== 1'b0 ||
      m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || irq !== 1'b0) begin
    fail("port active in reset");
  end
  rst_n = 1'b1;
  u_seq.max_delay = 60;
  expects.delete();
  expected_retired = 0;
  rd_check(REG_ID, JM_ID_VALUE);
  rd_check(REG_STATUS, 0);
  rd_check(REG_RETIRED, 0);
  rd_check(REG_RING_HEAD, 0);
  rd_check(REG_CTRL, 0);
  rd_check(REG_SEM_BASE, 0);
  test_basic();
endtask

initial begin
  int unsigned seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  $display("build %s seed %0d", BUILD == JM_BUILD_LARGE ? "large" : "small", seed);
  void'($urandom(seed));
  s_axil_awvalid = 1'b0;
  s_axil_wvalid  = 1'b0;
  s_axil_bready  = 1'b0;
  s_axil_arvalid = 1'b0;
  s_axil_rready  = 1'b0;
  repeat (5) @(posedge clk);
  if (s_axil_awready !== 1'b0 || s_axil_arready !== 1'b0 || m_axi_rready !== 1'b0 ||
      m_axi_bready !== 1'b0) begin
    fail("ready asserted in reset");
  end
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
  test_registers();
  test_register_order();
  test_basic();
  test_wrap();
  test_outstanding();
  test_decode();
  test_halt_tail();
  test_engine_errors();
  test_fetch_error();
  test_record_error();
  test_abort();
  test_sem_wait();
  test_ring_shrink();
  test_sem_strobe_race();
  test_abort_error();
  test_random(400);
  test_concurrent(300);
  test_dr14();
  test_dr3();
  test_records_pipelined();
  test_issue_rate();
  test_record_error_pipelined();
  test_abort_every_engine();
  test_abort_twice();
  test_abort_sweep_end();
  test_abort_record_error_halted();
  test_abort_record_error_drain();
  test_stop_older_waiting();
  test_abort_landing();
  test_clear_during_abort();
  test_stop_wrap();
  test_reset();
  if (failures == 0) begin
    $display("PASS jm_ctrl_tb %0d cycles", cycles);
  end else begin
    $display("FAIL jm_ctrl_tb %0d failures", failures);
  end
  $finish;
end

final begin
  if (failures != 0) $fatal(1, "failures");
end
