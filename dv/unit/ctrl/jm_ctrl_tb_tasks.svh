// register access, driven and sampled on the falling edge so the handshakes of the next
// rising edge are known
task automatic reg_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output logic [1:0] resp);
  bit aw_fire;
  bit w_fire;
  @(negedge clk);
  s_axil_awaddr  = addr;
  s_axil_awvalid = 1'b1;
  s_axil_wdata   = data;
  s_axil_wstrb   = strb;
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
  resp = s_axil_bresp;
  @(negedge clk);
  s_axil_bready = 1'b0;
endtask

task automatic reg_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                        output logic [1:0] resp);
  @(negedge clk);
  s_axil_araddr  = addr;
  s_axil_arvalid = 1'b1;
  s_axil_rready  = 1'b1;
  while (!s_axil_arready) @(negedge clk);
  @(negedge clk);
  s_axil_arvalid = 1'b0;
  while (!s_axil_rvalid) @(negedge clk);
  data = s_axil_rdata;
  resp = s_axil_rresp;
  @(negedge clk);
  s_axil_rready = 1'b0;
endtask

task automatic fail(input string what);
  failures++;
  $display("FAIL %s", what);
endtask

task automatic wr(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                  input logic [1:0] expect_resp = AXI_RESP_OKAY);
  logic [1:0] resp;
  reg_write(addr, data, 4'hF, resp);
  if (resp !== expect_resp)
    fail($sformatf("write 0x%03h resp %0d, expected %0d", addr, resp, expect_resp));
endtask

task automatic rd_check(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] expect_data,
                        input logic [1:0] expect_resp = AXI_RESP_OKAY);
  logic [31:0] data;
  logic [ 1:0] resp;
  reg_read(addr, data, resp);
  if (resp !== expect_resp || data !== expect_data) begin
    fail($sformatf(
         "read 0x%03h = 0x%08h resp %0d, expected 0x%08h resp %0d",
         addr,
         data,
         resp,
         expect_data,
         expect_resp
         ));
  end
endtask


// ring model
typedef struct {
  int unsigned slot;
  logic [15:0] tag;
  jm_status_e  status;
  jm_cause_e   cause;
} expect_t;

int unsigned ring_log2 = 4;
int unsigned sw_tail = 0;
int unsigned expected_retired = 0;
expect_t expects[$];

function automatic int unsigned ring_slots();
  return 1 << ring_log2;
endfunction

function automatic void poke_bytes(longint unsigned addr, logic [CMD_BITS-1:0] data,
                                   int unsigned bytes);
  for (int i = 0; i < bytes; i++) u_mem.poke(addr + i, data[i*8+:8]);
endfunction

function automatic logic [63:0] peek_record(int unsigned slot);
  logic [63:0] value;
  for (int i = 0; i < 8; i++) value[i*8+:8] = u_mem.peek(CQ_BASE + 8 * slot + i);
  return value;
endfunction

function automatic void poison_records();
  for (int s = 0; s < ring_slots(); s++) begin
    for (int i = 0; i < 8; i++) u_mem.poke(CQ_BASE + 8 * s + i, 8'hFF);
  end
endfunction

function automatic void push_cmd(logic [CMD_BITS-1:0] data, jm_status_e status,
                                 jm_cause_e cause = CAUSE_NONE);
  expect_t entry;
  poke_bytes(RING_BASE + 64 * sw_tail, data, CMD_BYTES);
  note_command(sw_tail, data);
  entry.slot = sw_tail;
  entry.tag = (status == STAT_CANCELLED || status == STAT_ABORTED) ? 16'd0 : data[31:16];
  entry.status = status;
  entry.cause = cause;
  expects.push_back(entry);
  sw_tail = (sw_tail + 1) % ring_slots();
endfunction

task automatic doorbell();
  if (trace) $display("%0d doorbell %0d, %0d expected", cycles, sw_tail, expects.size());
  wr(REG_RING_TAIL, sw_tail);
endtask

task automatic wait_idle(input int unsigned limit = 100000);
  logic [31:0] status;
  logic [1:0] resp;
  int unsigned polls = 0;
  do begin
    repeat (8) @(posedge clk);
    reg_read(REG_STATUS, status, resp);
    polls++;
  end while ((status[0] || status[2]) && polls < limit);
  if (status[0] || status[2]) fail("engine stays busy");
endtask

task automatic check_records(input string name);
  bit seen[int unsigned];
  foreach (expects[i]) begin
    jm_record_t record;
    record = jm_record_t'(peek_record(expects[i].slot));
    seen[expects[i].slot] = 1;
    if (record.slot !== 16'(expects[i].slot) || record.tag !== expects[i].tag ||
        record.status !== expects[i].status || record.cause !== expects[i].cause ||
        record.reserved !== 16'd0) begin
      fail($sformatf(
           "%s: slot %0d record %0h/%0h/%0d/%0d, expected %0h/%0h/%0d/%0d",
           name,
           expects[i].slot,
           record.slot,
           record.tag,
           record.status,
           record.cause,
           expects[i].slot,
           expects[i].tag,
           expects[i].status,
           expects[i].cause
           ));
    end
    expected_retired++;
  end
  for (int s = 0; s < ring_slots(); s++) begin
    if (!seen.exists(s) && peek_record(s) !== '1)
      fail($sformatf("%s: stray record at slot %0d", name, s));
  end
  rd_check(REG_RETIRED, expected_retired);
  foreach (expects[i]) commands.delete(expects[i].slot);
  expects.delete();
  poison_records();
endtask

// command builders
function automatic logic [CMD_BITS-1:0] dma_cmd(
    jm_opcode_e op, logic [15:0] tag, logic [63:0] mem_addr, logic [31:0] spad_addr,
    logic [31:0] row_bytes, logic [15:0] count1 = 1, logic [15:0] count2 = 1,
    logic [31:0] spad_stride1 = 0, logic [31:0] spad_stride2 = 0);
  jm_cmd_dma_t c = '0;
  c.opcode = 8'(op);
  c.tag = tag;
  c.mem_addr = mem_addr;
  c.spad_addr = spad_addr;
  c.row_bytes = row_bytes;
  c.count1 = count1;
  c.count2 = count2;
  c.mem_stride1 = 32'h100;
  c.mem_stride2 = 32'h1000;
  c.spad_stride1 = spad_stride1;
  c.spad_stride2 = spad_stride2;
  return c;
endfunction

function automatic logic [CMD_BITS-1:0] mm_cmd(logic [15:0] tag, int unsigned m, int unsigned n,
                                               int unsigned k);
  jm_cmd_mm_t c = '0;
  c.opcode = 8'(OP_MATMUL);
  c.tag = tag;
  c.a_fmt = FMT_INT8;
  c.b_fmt = FMT_UINT8;
  c.out.out_fmt = OUT_INT32;
  c.m_minus1 = 16'(m - 1);
  c.n_minus1 = 16'(n - 1);
  c.k_minus1 = 16'(k - 1);
  c.a_addr = 48'h0;
  c.a_stride = 24'(((k + LINE_BYTES - 1) / LINE_BYTES) * LINE_BYTES);
  c.b_addr = 48'(SPAD_BYTES / 4);
  c.b_stride = 24'(((n + LINE_BYTES - 1) / LINE_BYTES) * LINE_BYTES);
  c.c_addr = 48'(SPAD_BYTES / 2);
  c.c_stride = 24'(((4 * n + LINE_BYTES - 1) / LINE_BYTES) * LINE_BYTES);
  return c;
endfunction

function automatic logic [CMD_BITS-1:0] pp_cmd(logic [15:0] tag, int unsigned src,
                                               int unsigned dst, int unsigned rows,
                                               int unsigned cols);
  jm_cmd_pp_t c = '0;
  c.opcode = 8'(OP_POSTPROC);
  c.tag = tag;
  c.in_fmt = PP_IN_FP32;
  c.out_fmt = OUT_BF16;
  c.rows_minus1 = 16'(rows - 1);
  c.cols_minus1 = 16'(cols - 1);
  c.src_addr = src;
  c.dst_addr = dst;
  c.src_stride = ((4 * cols + LINE_BYTES - 1) / LINE_BYTES) * LINE_BYTES;
  c.dst_stride = ((2 * cols + LINE_BYTES - 1) / LINE_BYTES) * LINE_BYTES;
  return c;
endfunction

function automatic logic [CMD_BITS-1:0] sem_cmd(jm_opcode_e op, logic [15:0] tag, int unsigned idx,
                                                logic [31:0] value, bit mem_write = 0,
                                                logic [63:0] mem_addr = 0);
  jm_cmd_sem_t c = '0;
  c.opcode = 8'(op);
  c.tag = tag;
  c.sem = SEM_IDX_W'(idx);
  c.value = value;
  c.mem_write = mem_write;
  c.mem_addr = mem_addr;
  return c;
endfunction

function automatic logic [CMD_BITS-1:0] misc_cmd(jm_opcode_e op, logic [15:0] tag,
                                                 logic [2:0] vector = 0);
  jm_cmd_misc_t c = '0;
  c.opcode = 8'(op);
  c.tag = tag;
  c.vector = vector;
  return c;
endfunction

task automatic setup_ring(input int unsigned log2_size);
  ring_log2 = log2_size;
  wr(REG_CTRL, 0);
  wait_idle();
  wr(REG_RING_BASE_LO, 32'(RING_BASE));
  wr(REG_RING_BASE_HI, 32'(RING_BASE >> 32));
  wr(REG_CQ_BASE_LO, 32'(CQ_BASE));
  wr(REG_CQ_BASE_HI, 32'(CQ_BASE >> 32));
  wr(REG_RING_SIZE, log2_size);
  wr(REG_RING_HEAD, 0);
  wr(REG_RING_TAIL, 0);
  sw_tail = 0;
  forget_commands();
  poison_records();
  wr(REG_CTRL, 1);
endtask
