module tb_vpu_spad
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
);

  import "DPI-C" function void jm_vpu_ref_open(input int build);
  import "DPI-C" function void jm_vpu_ref_spad_set(
    input int addr,
    input int value
  );
  import "DPI-C" function int jm_vpu_ref_spad_get(input int addr);
  import "DPI-C" function void jm_vpu_ref_cmd_byte(
    input int index,
    input int value
  );
  import "DPI-C" function int jm_vpu_ref_post();

  typedef jm_cfg#(BUILD) cfg;
  typedef cfg::spad_req_t spad_req_t;
  typedef cfg::spad_rsp_t spad_rsp_t;
  typedef cfg::drain_row_t drain_row_t;

  localparam int unsigned PORTS = SPAD_REQUESTERS;
  localparam int unsigned SPAD_BYTES = jm_spad_bytes(BUILD);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LANES = jm_lanes(BUILD);
  localparam int unsigned ROW_BEATS = 16;
  localparam int unsigned COLS = ROW_BEATS * LANES;
  localparam int unsigned STRIDE = 1024;
  localparam int unsigned SHORT_ROWS = 24;
  localparam int unsigned LONG_ROWS = 48;
  localparam int unsigned SRC_BASE = 0;
  localparam int unsigned DST_BASE = SPAD_BYTES / 4;
  localparam int unsigned WATCHDOG = 20_000;
  // 16.000 cycles per row plus 0.010, in thousandths
  localparam int unsigned LIMIT_MILLI = ROW_BEATS * 1000 + 10;
  // destination rows with a gap may lose a cycle where a row end meets the read
  localparam int unsigned GAP_LIMIT_MILLI = ROW_BEATS * 1000 + 1000;

  typedef struct {
    string name;
    jm_pp_in_fmt_e in_fmt;
    jm_out_fmt_e out_fmt;
  } format_t;

  logic clk;
  // reset starts high, so that its assertion at time 0 is an edge for the asynchronous flops
  logic rst_n = 1'b1;

  // scratchpad ports, the testbench owns the DMA pair and the feeder ports stay idle
  logic [PORTS-1:0] req_valid;
  logic [PORTS-1:0] req_ready;
  spad_req_t [PORTS-1:0] req;
  logic [PORTS-1:0] rsp_valid;
  spad_rsp_t [PORTS-1:0] rsp;
  logic dma_wr_valid;
  spad_req_t dma_wr;
  logic dma_rd_valid;
  spad_req_t dma_rd;
  logic pp_rd_valid;
  spad_req_t pp_rd;
  logic pp_wr_valid;
  spad_req_t pp_wr;

  always_comb begin
    req_valid = '0;
    req = '0;
    req_valid[SPAD_DMA_WR] = dma_wr_valid;
    req[SPAD_DMA_WR] = dma_wr;
    req_valid[SPAD_DMA_RD] = dma_rd_valid;
    req[SPAD_DMA_RD] = dma_rd;
    req_valid[SPAD_PP_RD] = pp_rd_valid;
    req[SPAD_PP_RD] = pp_rd;
    req_valid[SPAD_PP_WR] = pp_wr_valid;
    req[SPAD_PP_WR] = pp_wr;
  end

  logic cmd_vpu_pp_valid;
  logic cmd_vpu_pp_ready;
  jm_pp_desc_t cmd_vpu_pp;
  logic vpu_cmd_done_valid;
  jm_done_t vpu_cmd_done;
  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_vpu_drain_ready;
  logic vpu_seq_done_valid;
  logic vpu_seq_row_done;
  logic vpu_seq_idle;
  logic acc_vpu_row_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  jm_vpu #(
      .BUILD(BUILD)
  ) u_vpu (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_eng_abort      (1'b0),
      .seq_vpu_drain_valid(1'b0),
      .seq_vpu_drain_ready(seq_vpu_drain_ready),
      .seq_vpu_drain      ('0),
      .vpu_seq_done_valid (vpu_seq_done_valid),
      .vpu_seq_row_done   (vpu_seq_row_done),
      .vpu_seq_idle       (vpu_seq_idle),
      .cmd_vpu_pp_valid   (cmd_vpu_pp_valid),
      .cmd_vpu_pp_ready   (cmd_vpu_pp_ready),
      .cmd_vpu_pp         (cmd_vpu_pp),
      .vpu_cmd_done_valid (vpu_cmd_done_valid),
      .vpu_cmd_done       (vpu_cmd_done),
      .acc_vpu_row_valid  (1'b0),
      .acc_vpu_row_ready  (acc_vpu_row_ready),
      .acc_vpu_row        ('0),
      .vpu_spad_rd_valid  (pp_rd_valid),
      .spad_vpu_rd_ready  (req_ready[SPAD_PP_RD]),
      .vpu_spad_rd        (pp_rd),
      .spad_vpu_data_valid(rsp_valid[SPAD_PP_RD]),
      .spad_vpu_data      (rsp[SPAD_PP_RD]),
      .vpu_spad_wr_valid  (pp_wr_valid),
      .spad_vpu_wr_ready  (req_ready[SPAD_PP_WR]),
      .vpu_spad_wr        (pp_wr)
  );

  jm_spad #(
      .BUILD(BUILD)
  ) u_spad (
      .clk                (clk),
      .rst_n              (rst_n),
      .unit_spad_req_valid(req_valid),
      .spad_unit_req_ready(req_ready),
      .unit_spad_req      (req),
      .spad_unit_rsp_valid(rsp_valid),
      .spad_unit_rsp      (rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // handshakes counted at the clock edge
  longint unsigned cycle = 0;
  int unsigned dma_writes = 0;
  int unsigned dma_reads = 0;
  int unsigned pp_taken = 0;
  int unsigned pp_done = 0;
  longint unsigned start_cycle = 0;
  longint unsigned done_cycle = 0;
  int unsigned rd_refused = 0;
  int unsigned wr_refused = 0;
  int unsigned wr_deferred = 0;
  int unsigned wr_swapped = 0;
  int unsigned beat_fill_max = 0;
  spad_rsp_t read_lines[$];
  int unsigned errors = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (dma_wr_valid && req_ready[SPAD_DMA_WR]) dma_writes <= dma_writes + 1;
    if (dma_rd_valid && req_ready[SPAD_DMA_RD]) dma_reads <= dma_reads + 1;
    if (rsp_valid[SPAD_DMA_RD]) read_lines.push_back(rsp[SPAD_DMA_RD]);
    if (pp_rd_valid && !req_ready[SPAD_PP_RD]) rd_refused <= rd_refused + 1;
    if (pp_wr_valid && !req_ready[SPAD_PP_WR]) wr_refused <= wr_refused + 1;
    if (u_vpu.u_out.wr_defer) wr_deferred <= wr_deferred + 1;
    if (u_vpu.u_out.wr_meet && u_vpu.u_out.wr_show_b) wr_swapped <= wr_swapped + 1;
    if (32'(u_vpu.beat_fifo_count) > beat_fill_max) beat_fill_max <= 32'(u_vpu.beat_fifo_count);
    if (cmd_vpu_pp_valid && cmd_vpu_pp_ready) begin
      pp_taken <= pp_taken + 1;
      start_cycle <= cycle;
    end
    if (vpu_cmd_done_valid) begin
      pp_done <= pp_done + 1;
      done_cycle <= cycle;
    end
  end

  // whole lines through the DMA write port, into the model as well
  task automatic fill_line(int unsigned line, logic [LINE_BITS-1:0] data);
    int unsigned mark;

    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      jm_vpu_ref_spad_set(int'(line * LINE_BYTES + b), int'(data[8*b+:8]));
    end
    mark = dma_writes;
    @(negedge clk);
    dma_wr_valid = 1'b1;
    dma_wr.write = 1'b1;
    dma_wr.line  = cfg::LINE_ADDR_W'(line);
    dma_wr.mask  = '1;
    dma_wr.data  = data;
    wait (dma_writes != mark);
    @(negedge clk);
    dma_wr_valid = 1'b0;
  endtask

  task automatic read_line(int unsigned line, output logic [LINE_BITS-1:0] data);
    int unsigned mark;
    int unsigned queued;

    mark   = dma_reads;
    queued = read_lines.size();
    @(negedge clk);
    dma_rd_valid = 1'b1;
    dma_rd.write = 1'b0;
    dma_rd.line  = cfg::LINE_ADDR_W'(line);
    dma_rd.mask  = '0;
    dma_rd.data  = '0;
    wait (dma_reads != mark);
    @(negedge clk);
    dma_rd_valid = 1'b0;
    wait (read_lines.size() != queued);
    data = read_lines.pop_front().data;
  endtask

  // values of magnitude 2^-3 to 2^4 in every 16-bit half, so they hold as FP32 and as BF16
  function automatic logic [15:0] moderate_half();
    return {1'($urandom_range(0, 1)), 8'($urandom_range(124, 131)), 7'($urandom())};
  endfunction

  task automatic fill_source();
    logic [LINE_BITS-1:0] data;

    for (int unsigned line = 0; line < LONG_ROWS * STRIDE / LINE_BYTES; line++) begin
      for (int unsigned half = 0; half < LINE_BYTES / 2; half++) begin
        data[16*half+:16] = moderate_half();
      end
      fill_line(SRC_BASE / LINE_BYTES + line, data);
    end
  endtask

  function automatic int model_post(input jm_pp_desc_t desc);
    logic [63:0][7:0] bytes;

    bytes = '0;
    bytes[0] = 8'h04;
    bytes[2] = 8'(desc.job.id);
    bytes[4] = {desc.out_fmt, desc.in_fmt};
    {bytes[9], bytes[8]} = 16'(desc.rows - 1);
    {bytes[11], bytes[10]} = 16'(desc.cols - 1);
    {bytes[15], bytes[14], bytes[13], bytes[12]} = 32'(desc.src_addr);
    {bytes[19], bytes[18], bytes[17], bytes[16]} = 32'(desc.dst_addr);
    {bytes[23], bytes[22], bytes[21], bytes[20]} = 32'(desc.src_stride);
    {bytes[27], bytes[26], bytes[25], bytes[24]} = 32'(desc.dst_stride);
    for (int i = 0; i < 64; i++) jm_vpu_ref_cmd_byte(i, int'(bytes[i]));
    return jm_vpu_ref_post();
  endfunction

  // destination rows read back and compared with the model's bytes
  task automatic compare_dst(input jm_pp_desc_t desc, input string name);
    logic [LINE_BITS-1:0] data;
    int unsigned first;
    int unsigned last;
    int unsigned diffs;
    int expected;

    first = desc.dst_addr / LINE_BYTES;
    last  = (desc.dst_addr + desc.rows * desc.dst_stride - 1) / LINE_BYTES;
    diffs = 0;
    for (int unsigned line = first; line <= last; line++) begin
      read_line(line, data);
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        expected = jm_vpu_ref_spad_get(int'(line * LINE_BYTES + b));
        if (expected[8] || 8'(expected) == data[8*b+:8]) continue;
        if (diffs < 8) begin
          $display("ERROR tb_vpu_spad %s: byte 0x%05x is 0x%02x, expected 0x%02x", name,
                   line * LINE_BYTES + b, data[8*b+:8], 8'(expected));
        end
        diffs++;
      end
    end
    if (diffs != 0) begin
      $display("ERROR tb_vpu_spad %s: %0d bytes differ", name, diffs);
      errors++;
    end
  endtask

  // busy cycles of one command, from its acceptance to its completion
  task automatic run_post(input jm_pp_desc_t desc, input string name, output int unsigned cycles);
    int unsigned taken;
    int unsigned done;
    int unsigned wait_cycles;
    int status;

    status = model_post(desc);
    if (status != 0) begin
      $display("ERROR tb_vpu_spad %s: the model did not complete the command (status 0x%0x)", name,
               status);
      $fatal(1);
    end
    taken = pp_taken;
    done  = pp_done;
    @(negedge clk);
    cmd_vpu_pp = desc;
    cmd_vpu_pp_valid = 1'b1;
    wait (pp_taken != taken);
    @(negedge clk);
    cmd_vpu_pp_valid = 1'b0;
    wait_cycles = 0;
    while (pp_done == done && wait_cycles < WATCHDOG) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (pp_done == done) begin
      $display("ERROR tb_vpu_spad %s: no completion after %0d cycles", name, WATCHDOG);
      $fatal(1);
    end
    cycles = int'(done_cycle - start_cycle);
    repeat (4) @(posedge clk);
    compare_dst(desc, name);
  endtask

  // 24 and then 48 rows at one placement, the added rows must take one cycle per source beat
  task automatic measure(input format_t format, input int unsigned offset,
                         input int unsigned dst_stride, input int unsigned limit_milli);
    jm_pp_desc_t desc;
    string name;
    int unsigned cycles[2];
    int unsigned refused[2][4];
    int unsigned per_row_milli;

    desc = '0;
    desc.job.id = '1;
    desc.cols = 17'(COLS);
    desc.in_fmt = format.in_fmt;
    desc.out_fmt = format.out_fmt;
    desc.src_addr = SPAD_ADDR_W'(SRC_BASE);
    desc.dst_addr = SPAD_ADDR_W'(DST_BASE + offset * LINE_BYTES);
    desc.src_stride = SPAD_ADDR_W'(STRIDE);
    desc.dst_stride = SPAD_ADDR_W'(dst_stride);
    name =
        $sformatf("%s, destination 0x%05x, stride 0x%0x", format.name, desc.dst_addr, dst_stride);
    for (int size = 0; size < 2; size++) begin
      desc.rows = 17'(size == 0 ? SHORT_ROWS : LONG_ROWS);
      refused[size][0] = rd_refused;
      refused[size][1] = wr_refused;
      refused[size][2] = wr_deferred;
      refused[size][3] = wr_swapped;
      beat_fill_max = 0;
      run_post(desc, $sformatf("%s, %0d rows", name, desc.rows), cycles[size]);
      refused[size][0] = rd_refused - refused[size][0];
      refused[size][1] = wr_refused - refused[size][1];
      refused[size][2] = wr_deferred - refused[size][2];
      refused[size][3] = wr_swapped - refused[size][3];
    end

    per_row_milli = (cycles[1] > cycles[0]) ?
        (cycles[1] - cycles[0]) * 1000 / (LONG_ROWS - SHORT_ROWS) : 0;
    $display(
        "tb_vpu_spad rate %s: %0d and %0d cycles for %0d and %0d rows, %0d.%03d cycles per row of %0d beats, reads refused %0d and %0d, writes refused %0d and %0d, writes deferred %0d and %0d, swapped %0d and %0d, beat queue up to %0d",
        name, cycles[0], cycles[1], SHORT_ROWS, LONG_ROWS, per_row_milli / 1000,
        per_row_milli % 1000, ROW_BEATS, refused[0][0], refused[1][0], refused[0][1],
        refused[1][1], refused[0][2], refused[1][2], refused[0][3], refused[1][3], beat_fill_max);
    if (per_row_milli == 0 || per_row_milli > limit_milli) begin
      $display("ERROR tb_vpu_spad rate %s: above %0d.%03d cycles per row", name,
               limit_milli / 1000, limit_milli % 1000);
      errors++;
    end
  endtask

  initial begin
    format_t formats[3];
    int unsigned offsets[6];
    int unsigned gap_offsets[2];
    int unsigned seed;

    formats[0] = '{"FP32 to FP32", PP_IN_FP32, OUT_FP32};
    formats[1] = '{"FP32 to BF16", PP_IN_FP32, OUT_BF16};
    formats[2] = '{"BF16 to FP32", PP_IN_BF16, OUT_FP32};
    // destination lines past a quarter of the scratchpad, 0x40200 and so on in the large build
    offsets = '{8, 3, 11, 14, 12, 0};
    gap_offsets = '{3, 8};

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    jm_vpu_ref_open(BUILD == JM_BUILD_LARGE ? 0 : 1);
    dma_wr_valid = 1'b0;
    dma_wr = '0;
    dma_rd_valid = 1'b0;
    dma_rd = '0;
    cmd_vpu_pp_valid = 1'b0;
    cmd_vpu_pp = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    fill_source();
    foreach (formats[f]) begin
      foreach (offsets[o]) measure(formats[f], offsets[o], STRIDE, LIMIT_MILLI);
    end

    // destination rows two lines apart
    foreach (formats[f]) begin
      foreach (gap_offsets[o])
      measure(formats[f], gap_offsets[o], STRIDE + 2 * LINE_BYTES, GAP_LIMIT_MILLI);
    end

    if (errors == 0) begin
      $display("tb_vpu_spad %0d placements of %0d formats, PASSED", $size(offsets) + $size
               (gap_offsets), $size(formats));
    end else begin
      $display("ERROR tb_vpu_spad %0d checks failed", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
