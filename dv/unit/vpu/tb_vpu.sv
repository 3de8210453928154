module tb_vpu
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_SMALL,
    parameter int unsigned COMMANDS = 40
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

  localparam int unsigned SPAD_BYTES = jm_spad_bytes(BUILD);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LANES = jm_lanes(BUILD);
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned MAX_COLS = (BUILD == JM_BUILD_LARGE) ? 400 : 160;
  // rows whose vectors just fill the 128 held lines, and rows one beat longer
  localparam int unsigned HOLD_COLS = 128 * LINE_BYTES / 4;
  localparam int unsigned LONG_COLS = HOLD_COLS + LANES;
  localparam int unsigned SRC_BASE = 0;
  localparam int unsigned DST_BASE = SPAD_BYTES / 4;
  localparam int unsigned VEC_BASE = SPAD_BYTES / 2;
  localparam int unsigned ROW_VALUE_BASE = SPAD_BYTES / 2 + SPAD_BYTES / 8;
  localparam int unsigned RED_BASE = SPAD_BYTES / 2 + SPAD_BYTES / 4;
  localparam int unsigned DRAIN_BASE = SPAD_BYTES / 2 + SPAD_BYTES / 4 + SPAD_BYTES / 8;
  localparam int unsigned DRAIN_ROWS = 4;
  localparam int unsigned WATCHDOG = 200_000;

  logic clk;
  // reset starts high, so that its assertion at time 0 is an edge for the asynchronous flops
  logic rst_n = 1'b1;
  logic cmd_vpu_pp_valid;
  logic cmd_vpu_pp_ready;
  jm_pp_desc_t cmd_vpu_pp;
  logic vpu_cmd_done_valid;
  jm_done_t vpu_cmd_done;
  logic vpu_seq_done_valid;
  logic vpu_seq_row_done;
  logic vpu_seq_idle;
  logic seq_vpu_drain_valid;
  logic seq_vpu_drain_ready;
  jm_drain_t seq_vpu_drain;
  logic acc_vpu_row_valid;
  logic acc_vpu_row_ready;
  drain_row_t acc_vpu_row;
  logic vpu_spad_rd_valid;
  logic spad_vpu_rd_ready;
  spad_req_t vpu_spad_rd;
  logic spad_vpu_data_valid;
  spad_rsp_t spad_vpu_data;
  logic vpu_spad_wr_valid;
  logic spad_vpu_wr_ready;
  spad_req_t vpu_spad_wr;

  jm_vpu #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_eng_abort      (1'b0),
      .seq_vpu_drain_valid(seq_vpu_drain_valid),
      .seq_vpu_drain_ready(seq_vpu_drain_ready),
      .seq_vpu_drain      (seq_vpu_drain),
      .vpu_seq_done_valid (vpu_seq_done_valid),
      .vpu_seq_row_done   (vpu_seq_row_done),
      .vpu_seq_idle       (vpu_seq_idle),
      .cmd_vpu_pp_valid   (cmd_vpu_pp_valid),
      .cmd_vpu_pp_ready   (cmd_vpu_pp_ready),
      .cmd_vpu_pp         (cmd_vpu_pp),
      .vpu_cmd_done_valid (vpu_cmd_done_valid),
      .vpu_cmd_done       (vpu_cmd_done),
      .acc_vpu_row_valid  (acc_vpu_row_valid),
      .acc_vpu_row_ready  (acc_vpu_row_ready),
      .acc_vpu_row        (acc_vpu_row),
      .vpu_spad_rd_valid  (vpu_spad_rd_valid),
      .spad_vpu_rd_ready  (spad_vpu_rd_ready),
      .vpu_spad_rd        (vpu_spad_rd),
      .spad_vpu_data_valid(spad_vpu_data_valid),
      .spad_vpu_data      (spad_vpu_data),
      .vpu_spad_wr_valid  (vpu_spad_wr_valid),
      .spad_vpu_wr_ready  (spad_vpu_wr_ready),
      .vpu_spad_wr        (vpu_spad_wr)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // scratchpad, read data returned SPAD_RD_LAT cycles after the request is taken
  logic [7:0] spad_mem[SPAD_BYTES];
  int unsigned rd_ready_pct;
  int unsigned wr_ready_pct;
  logic [SPAD_RD_LAT-1:0] rsp_valid_q;
  spad_rsp_t rsp_data_q[SPAD_RD_LAT];
  int unsigned errors = 0;
  int unsigned bytes_written = 0;
  int unsigned bytes_undefined = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_vpu_rd_ready <= 1'b0;
      spad_vpu_wr_ready <= 1'b0;
    end else begin
      spad_vpu_rd_ready <= ($urandom_range(0, 99) < rd_ready_pct);
      spad_vpu_wr_ready <= ($urandom_range(0, 99) < wr_ready_pct);
    end
  end

  // memory writes are blocking, as are the testbench's own fills
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= {rsp_valid_q[SPAD_RD_LAT-2:0], vpu_spad_rd_valid && spad_vpu_rd_ready};
      for (int stage = SPAD_RD_LAT - 1; stage > 0; stage--) begin
        rsp_data_q[stage] <= rsp_data_q[stage-1];
      end
      if (vpu_spad_rd_valid && spad_vpu_rd_ready) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          rsp_data_q[0].data[8*b+:8] <= spad_mem[int'(vpu_spad_rd.line)*LINE_BYTES+b];
        end
      end
      if (vpu_spad_wr_valid && spad_vpu_wr_ready) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (vpu_spad_wr.mask[b]) begin
            spad_mem[int'(vpu_spad_wr.line)*LINE_BYTES+b] = vpu_spad_wr.data[8*b+:8];
            bytes_written++;
          end
        end
      end
    end
  end

  assign spad_vpu_data_valid = rsp_valid_q[SPAD_RD_LAT-1];
  assign spad_vpu_data = rsp_data_q[SPAD_RD_LAT-1];

  // handshakes seen at the clock edge, and source beats taken for the rate
  int unsigned pp_taken = 0;
  int unsigned pp_done = 0;
  jm_done_t done_last;
  int unsigned beats_total = 0;
  int unsigned beats_mark = 0;
  longint unsigned cycle = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned second_row_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  int unsigned row_beats = 0;
  int unsigned drains_taken = 0;
  int unsigned drains_done = 0;
  bit idle_watch = 1'b0;
  bit idle_seen = 1'b0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cmd_vpu_pp_valid && cmd_vpu_pp_ready) pp_taken <= pp_taken + 1;
    if (seq_vpu_drain_valid && seq_vpu_drain_ready) drains_taken <= drains_taken + 1;
    if (vpu_seq_done_valid) drains_done <= drains_done + 1;
    if (idle_watch && u_dut.idle) idle_seen <= 1'b1;
    if (vpu_cmd_done_valid) begin
      pp_done   <= pp_done + 1;
      done_last <= vpu_cmd_done;
    end
    if (u_dut.src_beat_valid && u_dut.src_beat_ready) begin
      if (beats_total == beats_mark) first_beat_cycle <= cycle;
      if (beats_total == beats_mark + row_beats) second_row_cycle <= cycle;
      last_beat_cycle <= cycle;
      beats_total <= beats_total + 1;
    end
  end

  // accumulator rows of the drains, offered in drain order
  drain_row_t acc_rows[$];

  always @(posedge clk) begin
    if (acc_vpu_row_valid && acc_vpu_row_ready) void'(acc_rows.pop_front());
  end

  always @(negedge clk) begin
    acc_vpu_row_valid = (acc_rows.size() != 0);
    acc_vpu_row = (acc_rows.size() != 0) ? acc_rows[0] : '0;
  end

  function automatic logic [31:0] random_fp32(int unsigned low_exp, int unsigned high_exp);
    logic [31:0] value;
    value = $urandom();
    case ($urandom_range(
        0, 39
    ))
      0: value = {value[31], 31'b0};
      1: value = {value[31], 8'hFF, 23'b0};
      2: value = {value[31], 8'hFF, 1'b1, value[21:0]};
      3: value = {value[31], 8'h00, value[22:0]};
      default: value = {value[31], 8'($urandom_range(low_exp, high_exp)), value[22:0]};
    endcase
    return value;
  endfunction

  task automatic put_byte(int unsigned addr, logic [7:0] value);
    spad_mem[addr] = value;
    jm_vpu_ref_spad_set(addr, int'(value));
  endtask

  task automatic put_word(int unsigned addr, logic [31:0] value, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) put_byte(addr + i, value[8*i+:8]);
  endtask

  function automatic int unsigned line_up(int unsigned bytes);
    return (bytes + LINE_BYTES - 1) / LINE_BYTES * LINE_BYTES;
  endfunction

  function automatic int unsigned out_bytes(jm_out_fmt_e fmt);
    case (fmt)
      OUT_INT32, OUT_FP32: return 4;
      OUT_BF16: return 2;
      default: return 1;
    endcase
  endfunction

  // a difference is taken into the model, so it is reported at the command that made it
  task automatic compare_spad(input string name);
    int unsigned diffs;
    int expected;

    diffs = 0;
    for (int unsigned addr = 0; addr < SPAD_BYTES; addr++) begin
      expected = jm_vpu_ref_spad_get(int'(addr));
      if (expected[8]) bytes_undefined++;
      if (expected[8] || (8'(expected) == spad_mem[addr])) continue;
      if (diffs < 8) begin
        $display("ERROR tb_vpu %s: byte 0x%05x is 0x%02x, expected 0x%02x", name, addr,
                 spad_mem[addr], 8'(expected));
      end
      jm_vpu_ref_spad_set(int'(addr), int'(spad_mem[addr]));
      diffs++;
    end
    if (diffs != 0) begin
      $display("ERROR tb_vpu %s: %0d bytes differ", name, diffs);
      errors++;
    end
  endtask

  // the command through the model's ring, status << 8 | cause
  function automatic int model_post(input jm_pp_desc_t desc);
    logic [63:0][7:0] bytes;

    bytes = '0;
    bytes[0] = 8'h04;
    bytes[1] = {
      2'b00, desc.bias, desc.chan_scale, desc.normalize, desc.sub_exp, desc.row_sum, desc.row_max
    };
    bytes[2] = 8'(desc.job.id);
    bytes[4] = {desc.out_fmt, desc.in_fmt};
    bytes[5] = {3'b000, desc.ovf_nan, desc.sfu_fn};
    {bytes[9], bytes[8]} = 16'(desc.rows - 1);
    {bytes[11], bytes[10]} = 16'(desc.cols - 1);
    {bytes[15], bytes[14], bytes[13], bytes[12]} = 32'(desc.src_addr);
    {bytes[19], bytes[18], bytes[17], bytes[16]} = 32'(desc.dst_addr);
    {bytes[23], bytes[22], bytes[21], bytes[20]} = 32'(desc.src_stride);
    {bytes[27], bytes[26], bytes[25], bytes[24]} = 32'(desc.dst_stride);
    {bytes[31], bytes[30], bytes[29], bytes[28]} = 32'(desc.row_value_addr);
    {bytes[35], bytes[34], bytes[33], bytes[32]} = 32'(desc.red_addr);
    {bytes[39], bytes[38], bytes[37], bytes[36]} = 32'(desc.vec_addr);
    for (int i = 0; i < 64; i++) jm_vpu_ref_cmd_byte(i, int'(bytes[i]));
    return jm_vpu_ref_post();
  endfunction

  // one command on the model and the design, then the whole scratchpad compared
  task automatic run_post(input jm_pp_desc_t desc, input string name);
    int status;
    int unsigned wait_cycles;
    int unsigned taken;
    int unsigned done;

    status = model_post(desc);
    if (status != 0) begin
      $display("ERROR tb_vpu %s: the model did not complete the command (status 0x%0x)", name,
               status);
      errors++;
      return;
    end

    beats_mark = beats_total;
    taken = pp_taken;
    done = pp_done;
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
      $display("ERROR tb_vpu %s: no completion after %0d cycles", name, WATCHDOG);
      $fatal(1);
    end
    if (done_last.job != desc.job || done_last.error) begin
      $display("ERROR tb_vpu %s: completion for job %0d error %0d", name, done_last.job.id,
               done_last.error);
      errors++;
    end
    repeat (4) @(posedge clk);
    if (!vpu_seq_idle) begin
      $display("ERROR tb_vpu %s: not idle after its completion", name);
      errors++;
    end
    compare_spad(name);
  endtask

  // source rows, vectors and row values of a command, written to both scratchpads
  task automatic fill_inputs(input jm_pp_desc_t desc, input bit moderate);
    int unsigned src_bytes;
    int unsigned bias_base;
    logic [31:0] value;

    src_bytes = (desc.in_fmt == PP_IN_BF16) ? 2 : 4;
    for (int unsigned r = 0; r < desc.rows; r++) begin
      for (int unsigned c = 0; c < desc.cols; c++) begin
        case (desc.in_fmt)
          PP_IN_INT32, PP_IN_UINT32:
          value = $urandom_range(0, 3) == 0 ? $urandom() :
              32'($signed($urandom_range(0, 2000)) - 1000);
          PP_IN_BF16: value = 32'(random_fp32(118, 134) >> 16);
          default:
          value = moderate ? {1'b0, 8'($urandom_range(124, 130)), 23'($urandom())} :
              random_fp32(118, 134);
        endcase
        put_word(desc.src_addr + r * desc.src_stride + c * src_bytes, value, src_bytes);
      end
      if (desc.sub_exp || desc.normalize) begin
        put_word(desc.row_value_addr + 4 * r, moderate ? 32'h4000_0000 : random_fp32(120, 134), 4);
      end
    end
    bias_base = desc.chan_scale ? line_up(desc.vec_addr + 4 * desc.cols) : desc.vec_addr;
    for (int unsigned c = 0; c < desc.cols; c++) begin
      if (desc.chan_scale) put_word(desc.vec_addr + 4 * c, random_fp32(122, 130), 4);
      if (desc.bias) put_word(bias_base + 4 * c, random_fp32(120, 130), 4);
    end
  endtask

  function automatic jm_pp_desc_t random_desc(int unsigned index);
    jm_pp_desc_t desc;
    int unsigned src_row;
    int unsigned dst_row;
    bit integer_in;

    desc = '0;
    desc.job.id = CMD_ID_W'(index);
    desc.job.slot = SLOT_W'(index);
    desc.rows = 17'($urandom_range(1, 10));
    case ($urandom_range(
        0, 7
    ))
      0: desc.cols = 17'(LANES * $urandom_range(1, MAX_COLS / LANES));
      1: desc.cols = 17'($urandom_range(1, LANES));
      2: begin
        desc.rows = 17'($urandom_range(1, 6));
        desc.cols = 17'($urandom_range(MAX_COLS, 2 * LONG_COLS));
      end
      default: desc.cols = 17'($urandom_range(1, MAX_COLS));
    endcase
    desc.in_fmt = jm_pp_in_fmt_e'($urandom_range(0, 3));
    integer_in  = (desc.in_fmt == PP_IN_INT32) || (desc.in_fmt == PP_IN_UINT32);
    case ($urandom_range(
        0, 3
    ))
      0: desc.row_max = 1'b1;
      1: desc.row_sum = 1'b1;
      default: ;
    endcase
    desc.sub_exp = ($urandom_range(0, 3) == 0);
    desc.normalize = ($urandom_range(0, 3) == 0);
    desc.chan_scale = ($urandom_range(0, 2) == 0);
    desc.bias = ($urandom_range(0, 2) == 0);
    if (!desc.sub_exp && $urandom_range(0, 1) == 1)
      desc.sfu_fn = jm_sfu_fn_e'($urandom_range(1, 7));
    desc.out_fmt = jm_out_fmt_e'($urandom_range(1, 5));
    if (integer_in && !desc.row_max && !desc.row_sum && !desc.sub_exp && !desc.normalize &&
        !desc.chan_scale && !desc.bias && desc.sfu_fn == SFU_NONE && $urandom_range(
            0, 2
        ) == 0) begin
      desc.out_fmt = OUT_INT32;
    end
    desc.ovf_nan = 1'($urandom_range(0, 1));

    src_row = desc.cols * ((desc.in_fmt == PP_IN_BF16) ? 2 : 4);
    dst_row = desc.cols * out_bytes(desc.out_fmt);
    desc.src_stride = SPAD_ADDR_W'(line_up(src_row) + LINE_BYTES * $urandom_range(0, 2));
    desc.dst_stride = SPAD_ADDR_W'(line_up(dst_row) + LINE_BYTES * $urandom_range(0, 2));
    desc.src_addr = SPAD_ADDR_W'(SRC_BASE + LINE_BYTES * $urandom_range(0, 64));
    desc.dst_addr = SPAD_ADDR_W'(DST_BASE + LINE_BYTES * $urandom_range(0, 64));
    desc.vec_addr = SPAD_ADDR_W'(VEC_BASE + LINE_BYTES * $urandom_range(0, 16));
    desc.row_value_addr = SPAD_ADDR_W'(ROW_VALUE_BASE + 4 * $urandom_range(0, 64));
    desc.red_addr = SPAD_ADDR_W'(RED_BASE + 4 * $urandom_range(0, 64));
    return desc;
  endfunction

  // one command at full scratchpad speed, in source beats per cycle over the whole command and
  // over the rows after the first, which alone read their vector lines from the scratchpad
  task automatic measure_rate(input string name, input int unsigned rows, input int unsigned cols,
                              input bit scale, input bit bias, input bit full_rate);
    jm_pp_desc_t desc;
    int unsigned beats;
    int unsigned cycles;
    int unsigned later_beats;
    int unsigned later_cycles;
    int unsigned rate_milli;
    int unsigned later_milli;

    desc = '0;
    desc.job.id = '1;
    desc.rows = 17'(rows);
    desc.cols = 17'(cols);
    desc.in_fmt = PP_IN_FP32;
    desc.out_fmt = OUT_FP32;
    desc.chan_scale = scale;
    desc.bias = bias;
    desc.src_stride = SPAD_ADDR_W'(line_up(cols * 4));
    desc.dst_stride = SPAD_ADDR_W'(line_up(cols * 4));
    desc.src_addr = SPAD_ADDR_W'(SRC_BASE);
    desc.dst_addr = SPAD_ADDR_W'(DST_BASE);
    desc.vec_addr = SPAD_ADDR_W'(VEC_BASE);
    fill_inputs(desc, 1'b1);
    row_beats = (cols + LANES - 1) / LANES;
    run_post(desc, name);
    row_beats = 0;
    beats = beats_total - beats_mark;
    cycles = int'(last_beat_cycle - first_beat_cycle + 1);
    later_beats = beats - (cols + LANES - 1) / LANES;
    later_cycles = int'(last_beat_cycle - second_row_cycle + 1);
    rate_milli = beats * 1000 / cycles;
    later_milli = later_beats * 1000 / later_cycles;
    $display(
        "tb_vpu rate %s: %0d beats in %0d cycles, %0d.%03d beats per cycle, rows after the first %0d beats in %0d cycles, %0d.%03d beats per cycle",
        name, beats, cycles, rate_milli / 1000, rate_milli % 1000, later_beats, later_cycles,
        later_milli / 1000, later_milli % 1000);
    if (full_rate && later_beats != later_cycles) begin
      $display("ERROR tb_vpu rate %s: rows after the first below one source beat per cycle", name);
      errors++;
    end
  endtask

  // small whole numbers, so every product and sum of the drain case is exact
  function automatic logic [31:0] fp32_of(int unsigned value);
    int unsigned exponent;

    if (value == 0) return 32'h0;
    exponent = 0;
    while ((value >> (exponent + 1)) != 0) exponent++;
    return {1'b0, 8'(127 + exponent), 23'(value << (23 - exponent))};
  endfunction

  function automatic int unsigned drain_value(int unsigned row, int unsigned col);
    return col + row + 1;
  endfunction

  function automatic int unsigned drain_scale(int unsigned set, int unsigned col);
    return col % 4 + 1 + 4 * set;
  endfunction

  function automatic int unsigned drain_bias(int unsigned set, int unsigned col);
    return col * (set + 1) + set;
  endfunction

  // Two drains with the same vector lines from two matmuls, and a post-process between them
  // that keeps the unit busy. The vectors are rewritten while the post-process runs, as a load
  // ordered after the first matmul would, so the second drain must read them again.
  task automatic drain_vector_reload();
    jm_pp_desc_t desc;
    jm_drain_t drain;
    drain_row_t row;
    int unsigned bias_base;
    int unsigned c_stride;
    int unsigned drains_mark;
    int unsigned done_mark;
    int unsigned pp_mark;
    int unsigned pp_done_mark;
    int unsigned wait_cycles;
    int status;

    // post-process of the source region only
    desc = '0;
    desc.job.id = '1;
    desc.rows = 17'd8;
    desc.cols = 17'(LANES * 16);
    desc.in_fmt = PP_IN_FP32;
    desc.out_fmt = OUT_FP32;
    desc.src_stride = SPAD_ADDR_W'(line_up(LANES * 64));
    desc.dst_stride = SPAD_ADDR_W'(line_up(LANES * 64));
    desc.src_addr = SPAD_ADDR_W'(SRC_BASE);
    desc.dst_addr = SPAD_ADDR_W'(DST_BASE);
    desc.vec_addr = SPAD_ADDR_W'(VEC_BASE);
    fill_inputs(desc, 1'b1);
    status = model_post(desc);
    if (status != 0) begin
      $display("ERROR tb_vpu drain vector reload: the model did not complete the post-process");
      errors++;
      return;
    end

    // drain of a full N tile with chan_scale and bias, FP32 out
    bias_base = line_up(VEC_BASE + 4 * COLS);
    c_stride = line_up(4 * COLS);
    drain = '0;
    drain.cmd_first = 1'b1;
    drain.rows = 10'(DRAIN_ROWS);
    drain.n_valid = 17'(COLS);
    drain.out.out_fmt = OUT_FP32;
    drain.out.chan_scale = 1'b1;
    drain.out.bias = 1'b1;
    drain.c_stride = 24'(c_stride);
    drain.vec_addr = SPAD_ADDR_W'(VEC_BASE);
    drain.n = 17'(COLS);

    drains_mark = drains_taken;
    done_mark = drains_done;
    pp_mark = pp_taken;
    pp_done_mark = pp_done;
    for (int unsigned set = 0; set < 2; set++) begin
      for (int unsigned c = 0; c < COLS; c++) begin
        put_word(VEC_BASE + 4 * c, fp32_of(drain_scale(set, c)), 4);
        put_word(bias_base + 4 * c, fp32_of(drain_bias(set, c)), 4);
      end

      // expected rows go to the model only
      for (int unsigned r = 0; r < DRAIN_ROWS; r++) begin
        row = '0;
        row.row = ACC_ROW_W'(r);
        row.last = (r == DRAIN_ROWS - 1);
        row.kind = ACC_FP32;
        for (int unsigned c = 0; c < COLS; c++) begin
          logic [31:0] result;

          row.data[c] = fp32_of(drain_value(r, c));
          result = fp32_of(drain_value(r, c) * drain_scale(set, c) + drain_bias(set, c));
          for (int unsigned i = 0; i < 4; i++) begin
            jm_vpu_ref_spad_set(int'(DRAIN_BASE + (set * DRAIN_ROWS + r) * c_stride + 4 * c + i),
                                int'(result[8*i+:8]));
          end
        end
        acc_rows.push_back(row);
      end

      drain.c_addr = SPAD_ADDR_W'(DRAIN_BASE + set * DRAIN_ROWS * c_stride);
      @(negedge clk);
      seq_vpu_drain = drain;
      seq_vpu_drain_valid = 1'b1;
      wait (drains_taken != drains_mark + set);
      @(negedge clk);
      seq_vpu_drain_valid = 1'b0;

      if (set == 0) begin
        // the post-process follows the first drain without an idle cycle
        idle_watch = 1'b1;
        wait (u_dut.job_active && !u_dut.job_pp);
        @(negedge clk);
        cmd_vpu_pp = desc;
        cmd_vpu_pp_valid = 1'b1;
        wait (pp_taken != pp_mark);
        @(negedge clk);
        cmd_vpu_pp_valid = 1'b0;
      end else begin
        wait (!u_dut.vec_head_valid);
        idle_watch = 1'b0;
      end
    end

    wait_cycles = 0;
    while ((drains_done != done_mark + 2 || pp_done == pp_done_mark) && wait_cycles < WATCHDOG)
    begin
      @(negedge clk);
      wait_cycles++;
    end
    if (drains_done != done_mark + 2 || pp_done == pp_done_mark) begin
      $display(
          "ERROR tb_vpu drain vector reload: %0d drains and %0d post-processes done after %0d cycles",
          drains_done - done_mark, pp_done - pp_done_mark, WATCHDOG);
      $fatal(1);
    end
    if (idle_seen) begin
      $display(
          "ERROR tb_vpu drain vector reload: the unit went idle between the drains, so the case was not reached");
      errors++;
    end else begin
      $display(
          "tb_vpu drain vector reload: two drains of %0d rows with a post-process between them, no idle cycle",
          DRAIN_ROWS);
    end
    repeat (4) @(posedge clk);
    if (!vpu_seq_idle) begin
      $display("ERROR tb_vpu drain vector reload: not idle after its completion");
      errors++;
    end
    compare_spad("drain vector reload");
  endtask

  initial begin
    jm_pp_desc_t desc;
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    jm_vpu_ref_open(BUILD == JM_BUILD_LARGE ? 0 : 1);
    for (int unsigned addr = 0; addr < SPAD_BYTES; addr++) put_byte(addr, 8'($urandom()));
    rd_ready_pct = 70;
    wr_ready_pct = 70;
    cmd_vpu_pp_valid = 1'b0;
    cmd_vpu_pp = '0;
    seq_vpu_drain_valid = 1'b0;
    seq_vpu_drain = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int unsigned index = 0; index < COMMANDS; index++) begin
      desc = random_desc(index);
      if (index % 8 == 7) begin
        rd_ready_pct = 100;
        wr_ready_pct = 100;
      end else begin
        rd_ready_pct = $urandom_range(30, 100);
        wr_ready_pct = $urandom_range(30, 100);
      end
      fill_inputs(desc, 1'b0);
      run_post(desc, $sformatf("command %0d", index));
    end

    rd_ready_pct = 100;
    wr_ready_pct = 100;
    drain_vector_reload();

    rd_ready_pct = 100;
    wr_ready_pct = 100;
    measure_rate("plain", 16, LANES * 16, 1'b0, 1'b0, 1'b1);
    measure_rate("chan_scale", 16, LANES * 16, 1'b1, 1'b0, 1'b1);
    measure_rate("chan_scale and bias", 16, LANES * 16, 1'b1, 1'b1, 1'b1);
    measure_rate("chan_scale and bias, rows of 128 vector lines", 4, HOLD_COLS, 1'b1, 1'b1, 1'b1);
    measure_rate("chan_scale and bias, rows of 129 vector lines", 4, LONG_COLS, 1'b1, 1'b1, 1'b0);
    measure_rate("chan_scale and bias, rows of 256 vector lines", 3, 2 * HOLD_COLS, 1'b1, 1'b1,
                 1'b0);

    if (errors == 0) begin
      $display("tb_vpu %0d commands, %0d bytes written, %0d compared bytes left undefined, PASSED",
               COMMANDS, bytes_written, bytes_undefined);
    end else begin
      $display("ERROR tb_vpu %0d commands, %0d failed", COMMANDS, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
