`timescale 1ns / 1ps

module jm_gates_tb;

  localparam int unsigned BUS_BYTES = 16;
  localparam int unsigned REGION_BYTES = 65536;
  localparam int unsigned READS = 16;
  localparam int unsigned WRITES = 16;
  localparam int unsigned IDLE_CYCLES = 400;
  localparam int unsigned GEMM_CYCLES = 200000;

  localparam logic [47:0] RING_BASE = 48'h1000_0000;
  localparam logic [47:0] CQ_BASE = 48'h2000_0000;
  localparam logic [47:0] A_MEM = 48'h4000_0000;
  localparam logic [47:0] B_MEM = 48'h4000_1000;
  localparam logic [47:0] C_MEM = 48'h5000_0000;
  localparam int unsigned LOG2_SLOTS = 3;

  // INT8 GEMM of the small build, two passes of K
  localparam int unsigned M = 16;
  localparam int unsigned N = 16;
  localparam int unsigned K = 32;
  localparam int unsigned A_STRIDE = 32;
  localparam int unsigned B_STRIDE = 32;
  localparam int unsigned C_STRIDE = 64;
  localparam int unsigned A_SPAD = 0;
  localparam int unsigned B_SPAD = A_SPAD + M * A_STRIDE;
  localparam int unsigned C_SPAD = B_SPAD + K * B_STRIDE;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CONFIG0 = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [11:0] REG_RING_SIZE = 12'h028;
  localparam logic [11:0] REG_RING_HEAD = 12'h02C;
  localparam logic [11:0] REG_RING_TAIL = 12'h030;
  localparam logic [11:0] REG_CQ_BASE_LO = 12'h034;
  localparam logic [11:0] REG_CQ_BASE_HI = 12'h038;
  localparam logic [11:0] REG_RETIRED = 12'h03C;
  localparam logic [11:0] REG_ERR_CAUSE = 12'h040;
  localparam logic [11:0] REG_INT_STATUS = 12'h050;
  localparam logic [11:0] REG_INT_ENABLE = 12'h054;
  localparam logic [11:0] REG_CYCLES_LO = 12'h060;
  localparam logic [11:0] REG_SEM3 = 12'h08C;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [11:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [11:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;

  logic [3:0] m_axi_awid;
  logic [47:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [8*BUS_BYTES-1:0] m_axi_wdata;
  logic [BUS_BYTES-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [47:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [8*BUS_BYTES-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic irq;

  // the netlist has no parameters, the RTL run of the same testbench selects the small build
`ifdef JM_GATES_RTL
  jm_mxu_top #(.BUILD(jm_pkg::JM_BUILD_SMALL)) u_dut (.*);
`else
  jm_mxu_top u_dut (.*);
`endif

  always #5 clk = !clk;

  int errors = 0;
  longint unsigned cycle = 0;
  logic check_known = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // control outputs
  logic [10:0] control;

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_bready,
    irq
  };

  always @(negedge clk) begin
    if (check_known && ($isunknown(control) !== 1'b0)) begin
      fail($sformatf(
           "control output unknown: %b (awready wready arready bvalid rvalid, %s",
           control,
           "m_axi awvalid wvalid arvalid rready bready, irq)"
           ));
    end
  end

  // memory, four regions of 64 KiB picked by address bits 31 to 28
  logic [7:0] mem[4*REGION_BYTES];
  logic memory_fault = 1'b0;

  function automatic int region_index(input logic [47:0] addr);
    if (addr[47:32] != 0 || addr[27:16] != 0) return -1;
    case (addr[31:28])
      4'h1: return 0;
      4'h2: return 1;
      4'h4: return 2;
      4'h5: return 3;
      default: return -1;
    endcase
  endfunction

  function automatic int mem_index(input logic [47:0] addr);
    int region;
    region = region_index(addr);
    if (region < 0) return -1;
    return region * REGION_BYTES + int'(addr[15:0]);
  endfunction

  task automatic mem_put(input logic [47:0] addr, input logic [63:0] value, input int bytes);
    for (int i = 0; i < bytes; i++) begin
      mem[mem_index(addr+i)] = value[8*i+:8];
    end
  endtask

  function automatic logic [63:0] mem_get(input logic [47:0] addr, input int bytes);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < bytes; i++) begin
      value[8*i+:8] = mem[mem_index(addr+i)];
    end
    return value;
  endfunction

  // read bursts, answered in order
  logic [47:0] read_addr[READS];
  logic [7:0] read_len[READS];
  logic [2:0] read_size[READS];
  logic [3:0] read_id[READS];
  int read_wr = 0;
  int read_rd = 0;
  int read_count = 0;
  int read_beat = 0;

  assign m_axi_arready = rst_n && (read_count < READS);

  function automatic logic [8*BUS_BYTES-1:0] beat_data(input logic [47:0] addr);
    logic [8*BUS_BYTES-1:0] data;
    logic [47:0] line;
    int index;
    line  = addr & ~48'(BUS_BYTES - 1);
    index = mem_index(line);
    for (int i = 0; i < BUS_BYTES; i++) begin
      data[8*i+:8] = (index < 0) ? 8'h00 : mem[index+i];
    end
    return data;
  endfunction

  always @(*) begin
    m_axi_rvalid = rst_n && (read_count != 0);
    m_axi_rid = read_id[read_rd];
    m_axi_rlast = (read_beat == int'(read_len[read_rd]));
    m_axi_rresp = 2'b00;
    m_axi_rdata = beat_data(read_addr[read_rd] + 48'(read_beat << read_size[read_rd]));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        if (region_index(m_axi_araddr) < 0) begin
          memory_fault <= 1'b1;
          fail($sformatf("read of unmapped address %h", m_axi_araddr));
        end
        read_addr[read_wr] <= m_axi_araddr;
        read_len[read_wr] <= m_axi_arlen;
        read_size[read_wr] <= m_axi_arsize;
        read_id[read_wr] <= m_axi_arid;
        read_wr <= (read_wr + 1) % READS;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          read_beat <= 0;
          read_rd   <= (read_rd + 1) % READS;
        end else begin
          read_beat <= read_beat + 1;
        end
      end
      read_count <= read_count + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // write bursts, data applied to the oldest address
  logic [47:0] write_addr[WRITES];
  logic [2:0] write_size[WRITES];
  logic [3:0] write_id[WRITES];
  logic [3:0] resp_id[WRITES];
  int write_wr = 0;
  int write_rd = 0;
  int write_count = 0;
  int write_beat = 0;
  int resp_wr = 0;
  int resp_rd = 0;
  int resp_count = 0;

  assign m_axi_awready = rst_n && (write_count < WRITES);
  assign m_axi_wready = rst_n && (write_count != 0) && (resp_count < WRITES);
  assign m_axi_bvalid = rst_n && (resp_count != 0);
  assign m_axi_bid = resp_id[resp_rd];
  assign m_axi_bresp = 2'b00;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready) begin
        if (region_index(m_axi_awaddr) < 0) begin
          memory_fault <= 1'b1;
          fail($sformatf("write to unmapped address %h", m_axi_awaddr));
        end
        write_addr[write_wr] <= m_axi_awaddr;
        write_size[write_wr] <= m_axi_awsize;
        write_id[write_wr] <= m_axi_awid;
        write_wr <= (write_wr + 1) % WRITES;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        logic [47:0] line;
        int index;
        line  = (write_addr[write_rd] + 48'(write_beat << write_size[write_rd])) &
            ~48'(BUS_BYTES - 1);
        index = mem_index(line);
        for (int i = 0; i < BUS_BYTES; i++) begin
          if (m_axi_wstrb[i] && index >= 0) begin
            mem[index+i] = m_axi_wdata[8*i+:8];
          end
        end
        if (m_axi_wlast) begin
          write_beat <= 0;
          write_rd <= (write_rd + 1) % WRITES;
          resp_id[resp_wr] <= write_id[write_rd];
          resp_wr <= (resp_wr + 1) % WRITES;
        end else begin
          write_beat <= write_beat + 1;
        end
      end
      write_count <= write_count + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
      resp_count <= resp_count + int'(m_axi_wvalid && m_axi_wready && m_axi_wlast) -
          int'(m_axi_bvalid && m_axi_bready);
      if (m_axi_bvalid && m_axi_bready) begin
        resp_rd <= (resp_rd + 1) % WRITES;
      end
    end
  end

  // register port
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] value);
    int   wait_cycles;
    logic aw_done;
    logic w_done;
    @(posedge clk);
    #1;
    s_axil_awaddr = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata = value;
    s_axil_wstrb = 4'hF;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    wait_cycles = 0;
    forever begin
      @(posedge clk);
      if (s_axil_awready) aw_done = 1'b1;
      if (s_axil_wready) w_done = 1'b1;
      if (s_axil_bvalid) break;
      #1;
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
      if (++wait_cycles > 200) begin
        fail($sformatf("register write to %h did not complete", addr));
        break;
      end
    end
    if (s_axil_bresp !== 2'b00) fail($sformatf("write to %h answered %b", addr, s_axil_bresp));
    #1;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] value);
    int wait_cycles;
    @(posedge clk);
    #1;
    s_axil_araddr = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    wait_cycles = 0;
    value = 'x;
    forever begin
      @(posedge clk);
      if (s_axil_arready) begin
        #1;
        s_axil_arvalid = 1'b0;
        @(posedge clk);
      end
      if (s_axil_rvalid) break;
      if (++wait_cycles > 200) begin
        fail($sformatf("register read of %h did not complete", addr));
        break;
      end
    end
    value = s_axil_rdata;
    if ($isunknown(value)) fail($sformatf("read of %h returned %h", addr, value));
    #1;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
  endtask

  // command encoding
  task automatic put_dma(input int slot, input logic [7:0] opcode, input logic [15:0] tag,
                         input int row_bytes, input logic [47:0] mem_addr, input int spad_addr,
                         input int rows, input int spad_stride);
    logic [47:0] addr;
    addr = RING_BASE + 48'(64 * slot);
    for (int i = 0; i < 64; i++) mem_put(addr + i, 0, 1);
    mem_put(addr + 0, opcode, 1);
    mem_put(addr + 2, tag, 2);
    mem_put(addr + 4, row_bytes, 4);
    mem_put(addr + 8, mem_addr, 8);
    mem_put(addr + 16, spad_addr, 4);
    mem_put(addr + 20, rows, 2);
    mem_put(addr + 22, 1, 2);
    mem_put(addr + 24, row_bytes, 4);
    mem_put(addr + 32, spad_stride, 4);
  endtask

  task automatic put_matmul(input int slot, input logic [15:0] tag);
    logic [47:0] addr;
    addr = RING_BASE + 48'(64 * slot);
    for (int i = 0; i < 64; i++) mem_put(addr + i, 0, 1);
    mem_put(addr + 0, 8'd3, 1);
    mem_put(addr + 2, tag, 2);
    mem_put(addr + 8, M - 1, 2);
    mem_put(addr + 10, N - 1, 2);
    mem_put(addr + 12, K - 1, 2);
    mem_put(addr + 16, A_SPAD, 6);
    mem_put(addr + 22, B_SPAD, 6);
    mem_put(addr + 28, C_SPAD, 6);
    mem_put(addr + 34, A_STRIDE, 3);
    mem_put(addr + 37, B_STRIDE, 3);
    mem_put(addr + 40, C_STRIDE, 3);
  endtask

  // stimulus
  logic [31:0] value;
  logic signed [7:0] a[M][K];
  logic signed [7:0] b[K][N];
  logic signed [31:0] c;
  logic [63:0] record;
  integer seed = 1;
  int mismatches = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    for (int i = 0; i < 4 * REGION_BYTES; i++) mem[i] = 8'h00;

    // reset from an unknown state
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    check_known = 1'b1;
    repeat (8) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // idle register traffic
    while (cycle < 16 + IDLE_CYCLES) begin
      reg_read(REG_ID, value);
      if (value !== 32'h4A4D5855) fail($sformatf("ID reads %h", value));
      reg_read(REG_VERSION, value);
      reg_read(REG_CONFIG0, value);
      reg_read(REG_STATUS, value);
      if (value !== 32'h0) fail($sformatf("STATUS reads %h while idle", value));
      reg_read(REG_CYCLES_LO, value);
      reg_write(REG_SEM3, 32'(cycle));
      reg_read(REG_SEM3, value);
      reg_write(REG_INT_ENABLE, 32'h0);
      reg_read(REG_INT_STATUS, value);
      if (value !== 32'h0) fail($sformatf("INT_STATUS reads %h while idle", value));
    end
    $display("idle: %0d cycles of register traffic, %0d errors", cycle, errors);

    // operands and commands
    for (int i = 0; i < M; i++) begin
      for (int k = 0; k < K; k++) begin
        a[i][k] = 8'($random(seed));
        mem_put(A_MEM + 48'(i * K + k), a[i][k], 1);
      end
    end
    for (int k = 0; k < K; k++) begin
      for (int j = 0; j < N; j++) begin
        b[k][j] = 8'($random(seed));
        mem_put(B_MEM + 48'(k * N + j), b[k][j], 1);
      end
    end
    for (int i = 0; i < 8 << LOG2_SLOTS; i++) mem_put(CQ_BASE + i, 8'hEE, 1);
    put_dma(0, 8'd1, 16'd1, K, A_MEM, A_SPAD, M, A_STRIDE);
    put_dma(1, 8'd1, 16'd2, N, B_MEM, B_SPAD, K, B_STRIDE);
    put_matmul(2, 16'd3);
    put_dma(3, 8'd2, 16'd4, 4 * N, C_MEM, C_SPAD, M, C_STRIDE);

    reg_write(REG_RING_BASE_LO, RING_BASE[31:0]);
    reg_write(REG_RING_BASE_HI, 32'(RING_BASE[47:32]));
    reg_write(REG_RING_SIZE, LOG2_SLOTS);
    reg_write(REG_CQ_BASE_LO, CQ_BASE[31:0]);
    reg_write(REG_CQ_BASE_HI, 32'(CQ_BASE[47:32]));
    reg_write(REG_INT_ENABLE, 32'h3FF);
    reg_write(REG_CTRL, 32'h1);
    reg_write(REG_RING_TAIL, 4);

    // run to idle
    forever begin
      repeat (200) @(posedge clk);
      reg_read(REG_RING_HEAD, value);
      if (value == 4) begin
        reg_read(REG_STATUS, value);
        if (value == 0) break;
      end
      if (cycle > GEMM_CYCLES || memory_fault) begin
        fail($sformatf("ring not idle after %0d cycles (RING_HEAD or STATUS %h)", cycle, value));
        break;
      end
    end
    $display("gemm: ring idle at cycle %0d", cycle);

    // results, records and registers
    for (int i = 0; i < M; i++) begin
      for (int j = 0; j < N; j++) begin
        c = 0;
        for (int k = 0; k < K; k++) c += 32'(a[i][k]) * 32'(b[k][j]);
        value = mem_get(C_MEM + 48'(4 * (i * N + j)), 4);
        if (value !== c) begin
          if (mismatches < 8) fail($sformatf("C[%0d][%0d] is %h, expected %h", i, j, value, c));
          mismatches++;
        end
      end
    end
    if (mismatches != 0) fail($sformatf("%0d of %0d elements of C differ", mismatches, M * N));
    for (int slot = 0; slot < 4; slot++) begin
      record = mem_get(CQ_BASE + 48'(8 * slot), 8);
      if (record[15:0] !== 16'(slot) || record[31:16] !== 16'(slot + 1) ||
          record[47:32] !== 16'h0) begin
        fail($sformatf("record of slot %0d is %h", slot, record));
      end
    end
    reg_read(REG_RETIRED, value);
    if (value !== 4) fail($sformatf("RETIRED reads %h, expected 4", value));
    reg_read(REG_ERR_CAUSE, value);
    if (value !== 0) fail($sformatf("ERR_CAUSE reads %h", value));
    reg_read(REG_INT_STATUS, value);
    if (value !== 0) fail($sformatf("INT_STATUS reads %h", value));

    if (errors == 0) $display("PASS gates_gemm_s8 cycles=%0d", cycle);
    else $display("FAIL gates_gemm_s8 errors=%0d", errors);
    $finish;
  end

endmodule
