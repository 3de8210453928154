module tb_feed
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int R = jm_array_dim(BUILD);
  localparam int C = jm_array_dim(BUILD);
  localparam int SPAD = jm_spad_bytes(BUILD);
  localparam int LINE = jm_spad_line_bytes(BUILD);
  localparam int SKEW_SLOTS = 64;
  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int STALL_LIMIT = 20_000;

  typedef cfg::spad_req_t spad_req_t;
  typedef cfg::spad_rsp_t spad_rsp_t;
  typedef cfg::act_elem_t act_elem_t;
  typedef cfg::row_tag_t row_tag_t;
  typedef cfg::wt_row_t wt_row_t;
  typedef cfg::b_scale_t b_scale_t;

  // matmul under test
  typedef struct {
    int m;
    int n;
    int k;
    int a_addr;
    int b_addr;
    int c_addr;
    int a_stride;
    int b_stride;
    int c_stride;
    jm_in_fmt_e a_fmt;
    jm_in_fmt_e b_fmt;
    bit a_scaled;
    bit b_scaled;
    bit a_trans;
    bit b_trans;
    int a_scale_addr;
    int b_scale_addr;
    int job;
    int first_tile;
    int tiles;
  } cmd_t;

  // expected pass and tile, in walk order
  typedef struct {
    int cmd;
    int tile;
    int m0;
    int n0;
    int k0;
    int rows;
    int k_valid;
    int n_valid;
    bit first;
    bit last;
  } exp_pass_t;

  typedef struct {
    int cmd;
    int m0;
    int n0;
    int rows;
    int n_valid;
    int half;
    int last_time;
    bit cmd_last;
  } exp_tile_t;

  // pass handed to the feeder, waiting for its rows
  typedef struct {
    int expected;
    int bank;
    int half;
    int a_addr;
    int row;
  } live_pass_t;

  logic clk = 1'b0;
  // reset falls at time 0, so that the asynchronous flops see an edge before the first clock
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  logic cmd_seq_mm_valid;
  logic cmd_seq_mm_ready;
  jm_mm_desc_t cmd_seq_mm;
  logic seq_cmd_done_valid;
  jm_done_t seq_cmd_done;
  logic cmd_eng_abort;
  logic seq_cmd_idle;
  logic seq_dma_desc_valid;
  jm_dma_desc_t seq_dma_desc;
  logic seq_feed_pass_valid;
  logic seq_feed_pass_ready;
  jm_pass_t seq_feed_pass;
  logic feed_seq_idle;
  logic seq_acc_take_valid;
  logic seq_acc_take_half;
  logic [ACC_HALVES-1:0] acc_seq_owned;
  logic seq_acc_drain_valid;
  logic seq_acc_drain_ready;
  jm_drain_t seq_acc_drain;
  logic acc_seq_idle;
  logic seq_vpu_drain_valid;
  logic seq_vpu_drain_ready;
  jm_drain_t seq_vpu_drain;
  logic vpu_seq_done_valid;
  logic vpu_seq_idle;

  logic [2:0] spad_req_valid;
  logic [2:0] spad_req_ready;
  spad_req_t [2:0] spad_req;
  logic [2:0] spad_rsp_valid;
  spad_rsp_t [2:0] spad_rsp;

  act_elem_t [R-1:0] feed_array_act;
  row_tag_t feed_array_tag;
  wt_row_t feed_array_wt;
  b_scale_t feed_colred_bscale;
  logic feed_regs_row_launch;
  logic feed_seq_wt_loaded;
  jm_release_t [SEQ_RELEASES-1:0] seq_sb_release;

  always #5 clk = !clk;

  jm_seq #(
      .BUILD(BUILD)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_seq_mm_valid   (cmd_seq_mm_valid),
      .cmd_seq_mm_ready   (cmd_seq_mm_ready),
      .cmd_seq_mm         (cmd_seq_mm),
      .seq_cmd_done_valid (seq_cmd_done_valid),
      .seq_cmd_done       (seq_cmd_done),
      .cmd_eng_abort      (cmd_eng_abort),
      .seq_cmd_idle       (seq_cmd_idle),
      .seq_dma_desc_valid (seq_dma_desc_valid),
      .seq_dma_desc_ready (1'b1),
      .seq_dma_desc       (seq_dma_desc),
      .dma_seq_done_valid (1'b0),
      .dma_seq_done       ('0),
      .seq_feed_pass_valid(seq_feed_pass_valid),
      .seq_feed_pass_ready(seq_feed_pass_ready),
      .seq_feed_pass      (seq_feed_pass),
      .feed_seq_idle      (feed_seq_idle),
      .feed_seq_row_launch(feed_regs_row_launch),
      .feed_seq_wt_loaded (feed_seq_wt_loaded),
      .seq_sb_release     (seq_sb_release),
      .seq_acc_take_valid (seq_acc_take_valid),
      .seq_acc_take_half  (seq_acc_take_half),
      .acc_seq_owned      (acc_seq_owned),
      .seq_acc_drain_valid(seq_acc_drain_valid),
      .seq_acc_drain_ready(seq_acc_drain_ready),
      .seq_acc_drain      (seq_acc_drain),
      .acc_seq_idle       (acc_seq_idle),
      .seq_vpu_drain_valid(seq_vpu_drain_valid),
      .seq_vpu_drain_ready(seq_vpu_drain_ready),
      .seq_vpu_drain      (seq_vpu_drain),
      .vpu_seq_done_valid (vpu_seq_done_valid),
      .vpu_seq_idle       (vpu_seq_idle)
  );

  jm_feed #(
      .BUILD(BUILD)
  ) u_feed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_eng_abort        (cmd_eng_abort),
      .seq_feed_pass_valid  (seq_feed_pass_valid),
      .seq_feed_pass_ready  (seq_feed_pass_ready),
      .seq_feed_pass        (seq_feed_pass),
      .feed_seq_idle        (feed_seq_idle),
      .feed_seq_wt_loaded   (feed_seq_wt_loaded),
      .feed_spad_act_valid  (spad_req_valid[0]),
      .spad_feed_act_ready  (spad_req_ready[0]),
      .feed_spad_act        (spad_req[0]),
      .spad_feed_act_valid  (spad_rsp_valid[0]),
      .spad_feed_act        (spad_rsp[0]),
      .feed_spad_wt_valid   (spad_req_valid[1]),
      .spad_feed_wt_ready   (spad_req_ready[1]),
      .feed_spad_wt         (spad_req[1]),
      .spad_feed_wt_valid   (spad_rsp_valid[1]),
      .spad_feed_wt         (spad_rsp[1]),
      .feed_spad_scale_valid(spad_req_valid[2]),
      .spad_feed_scale_ready(spad_req_ready[2]),
      .feed_spad_scale      (spad_req[2]),
      .spad_feed_scale_valid(spad_rsp_valid[2]),
      .spad_feed_scale      (spad_rsp[2]),
      .feed_array_act       (feed_array_act),
      .feed_array_tag       (feed_array_tag),
      .feed_array_wt        (feed_array_wt),
      .feed_colred_bscale   (feed_colred_bscale),
      .feed_regs_row_launch (feed_regs_row_launch)
  );

  // scratchpad image and test state
  logic [7:0] mem[SPAD];
  cmd_t cmds[$];
  exp_pass_t exp_passes[$];
  exp_tile_t tiles[$];
  live_pass_t live_passes[$];

  int cyc = 0;
  int errors = 0;
  int last_progress = 0;

  // phase knobs
  int spad_stall_pct = 0;
  int drain_stall_pct = 0;
  int acc_delay = 8;
  int vpu_delay = 4;
  bit check_rate = 1'b1;

  // walk pointers
  int pass_idx = 0;
  int take_tile_idx = 0;
  int acc_drain_idx = 0;
  int vpu_drain_idx = 0;
  int release_idx = 0;
  int done_cmd_idx = 0;
  int pass_count = 0;
  int last_take_half = -1;
  bit abort_seen = 1'b0;
  int abort_start = 0;

  // statistics
  int rows_launched = 0;
  int passes_seen = 0;
  int tiles_done = 0;
  int cmds_done = 0;
  int bubbles = 0;
  int wt_writes = 0;
  int stalls_seen = 0;
  int first_pass_time = -1;
  int first_row_time = -1;
  int fp_pct = 0;
  int a_trans_pct = 0;
  bit force_fmt = 1'b0;
  jm_in_fmt_e forced_a_fmt = FMT_INT8;
  jm_in_fmt_e forced_b_fmt = FMT_INT8;
  int b_trans_pct = 0;
  int trans_rows = 0;
  int bscale_idx = 0;
  int bscale_scales = 0;
  int split_rows = 0;
  bit unsplit_at[16];
  int unsplit_time[2] = '{-100, -100};
  int plain_row_at[16];

  // array-side models
  logic [7:0] weight_bank[2][R][C];
  bit bank_active[2];
  act_elem_t exp_elem[SKEW_SLOTS][R];
  int row_time[ACC_HALF_ROWS];
  int prev_launch_time = -1;
  int prev_launch_tile = -1;

  // scratchpad read pipes, one per requester
  int read_time[3][$];
  int read_line[3][$];

  // accumulator and post-processor stand-ins
  int vpu_done_time[$];
  int acc_release_wait = 0;

  function automatic int delay_of(int k);
    return (k < R / 2) ? k : R - 1 - k;
  endfunction

  function automatic int minimum(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int round_up(int value, int unit);
    return ((value + unit - 1) / unit) * unit;
  endfunction

  function automatic bit is_fp(jm_in_fmt_e fmt);
    return fmt inside {FMT_E4M3, FMT_E5M2, FMT_E2M1};
  endfunction

  function automatic bit is_fp4(cmd_t cmd);
    return cmd.a_fmt == FMT_E2M1;
  endfunction

  function automatic bit is_split(cmd_t cmd);
    return BUILD == JM_BUILD_SMALL && cmd.a_fmt inside {FMT_E4M3, FMT_E5M2}
        && cmd.b_fmt inside {FMT_E4M3, FMT_E5M2};
  endfunction

  // K per pass, N tile and stored bytes of a command
  function automatic int k_pass(cmd_t cmd);
    return (is_fp4(cmd) || is_split(cmd)) ? 2 * R : R;
  endfunction

  function automatic int n_tile(cmd_t cmd);
    return is_split(cmd) ? C / 2 : C;
  endfunction

  function automatic int stored(cmd_t cmd, int count);
    return is_fp4(cmd) ? (count + 1) / 2 : count;
  endfunction

  function automatic int blocks(int count);
    return (count + 31) / 32;
  endfunction

  // stored element of an operand, a nibble at E2M1
  function automatic logic [7:0] stored_elem(int base, int stride, int row, int index, bit fp4);
    logic [7:0] value;
    if (!fp4) begin
      return mem[(base+row*stride+index)%SPAD];
    end
    value = mem[(base+row*stride+index/2)%SPAD];
    return (index % 2 != 0) ? {4'h0, value[7:4]} : {4'h0, value[3:0]};
  endfunction

  function automatic logic [7:0] a_elem(cmd_t cmd, int m, int k);
    return cmd.a_trans ? stored_elem(cmd.a_addr, cmd.a_stride, k, m, is_fp4(cmd)) :
        stored_elem(cmd.a_addr, cmd.a_stride, m, k, is_fp4(cmd));
  endfunction

  // scale group byte j of a pass, one past the blocks that start below K
  function automatic logic [7:0] scale_byte(bit scaled, int base, int index, exp_pass_t expected,
                                            int j);
    cmd_t cmd = cmds[expected.cmd];
    if (!scaled || j >= blocks(expected.k_valid)) begin
      return 8'h7F;
    end
    return mem[(base+index*blocks(cmd.k)+expected.k0/32+j)%SPAD];
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cyc, msg);
    end
  endtask

  // command list
  task automatic add_cmd(int m, int n, int k, bit random_place);
    cmd_t cmd;
    int   a_bytes;
    int   b_bytes;
    int   a_offset;
    cmd.m = m;
    cmd.n = n;
    cmd.k = k;
    cmd.a_fmt = ($urandom % 2 != 0) ? FMT_UINT8 : FMT_INT8;
    cmd.b_fmt = ($urandom % 2 != 0) ? FMT_UINT8 : FMT_INT8;
    cmd.a_scaled = 1'b0;
    cmd.b_scaled = 1'b0;
    if (($urandom % 100) < fp_pct) begin
      if ($urandom % 3 == 0) begin
        cmd.a_fmt = FMT_E2M1;
        cmd.b_fmt = FMT_E2M1;
      end else begin
        cmd.a_fmt = ($urandom % 2 != 0) ? FMT_E4M3 : FMT_E5M2;
        cmd.b_fmt = ($urandom % 2 != 0) ? FMT_E4M3 : FMT_E5M2;
      end
      cmd.a_scaled = ($urandom % 4 != 0);
      cmd.b_scaled = ($urandom % 4 != 0);
    end
    if (force_fmt) begin
      cmd.a_fmt = forced_a_fmt;
      cmd.b_fmt = forced_b_fmt;
      cmd.a_scaled = is_fp(cmd.a_fmt) && ($urandom % 4 != 0);
      cmd.b_scaled = is_fp(cmd.b_fmt) && ($urandom % 4 != 0);
    end
    cmd.a_trans = ($urandom % 100) < a_trans_pct;
    cmd.b_trans = ($urandom % 100) < b_trans_pct;
    cmd.a_scale_addr = $urandom % (SPAD - m * blocks(k));
    cmd.b_scale_addr = $urandom % (SPAD - n * blocks(k));
    // transposed A may start inside a line, as a sub-tile of the sequencer can
    a_offset = (cmd.a_trans && random_place && $urandom % 2 != 0) ? $urandom % LINE : 0;
    cmd.a_stride = round_up(a_offset + stored(cmd, cmd.a_trans ? m : k), LINE)
        + (random_place ? LINE * ($urandom % 2) : 0);
    cmd.b_stride = round_up(stored(cmd, cmd.b_trans ? k : n), LINE)
        + (random_place ? LINE * ($urandom % 2) : 0);
    cmd.c_stride = round_up(4 * n, LINE);
    a_bytes = (cmd.a_trans ? k : m) * cmd.a_stride;
    b_bytes = (cmd.b_trans ? n : k) * cmd.b_stride;
    cmd.a_addr = (random_place ? LINE * ($urandom % ((SPAD / 2 - a_bytes) / LINE)) : 0) + a_offset;
    cmd.b_addr = SPAD / 2 + (random_place ? LINE * ($urandom % ((SPAD / 4 - b_bytes) / LINE)) : 0);
    cmd.c_addr = 3 * SPAD / 4 + LINE * ($urandom % 64);
    cmd.job = 100 + cmds.size();
    cmd.first_tile = tiles.size();
    cmd.tiles = 0;
    if (a_bytes > SPAD / 2 || b_bytes > SPAD / 4) begin
      $fatal(1, "command too large for the scratchpad");
    end

    for (int n0 = 0; n0 < n; n0 += n_tile(cmd)) begin
      int height = ACC_HALF_ROWS;
      for (int m0 = 0; m0 < m; m0 += height) begin
        exp_tile_t tile;
        // with more than 8 passes the last N tile halves its tiles while less than two are
        // left, down to T_MIN rows (2 T_MIN for a transposed E2M1 A)
        if (k > 8 * k_pass(cmd) && n0 + n_tile(cmd) >= n && m - m0 < 2 * height
            && height > (BUILD == JM_BUILD_SMALL ? 32 : 64) * ((is_fp4(cmd) && cmd.a_trans) ? 2 : 1))
          height = height / 2;
        tile.cmd = cmds.size();
        tile.m0 = m0;
        tile.n0 = n0;
        tile.rows = minimum(height, m - m0);
        tile.n_valid = minimum(n_tile(cmd), n - n0);
        tile.half = -1;
        tile.last_time = -1;
        tile.cmd_last = (n0 + n_tile(cmd) >= n) && (m0 + height >= m);
        for (int k0 = 0; k0 < k; k0 += k_pass(cmd)) begin
          exp_pass_t expected;
          expected.cmd = cmds.size();
          expected.tile = tiles.size();
          expected.m0 = m0;
          expected.n0 = n0;
          expected.k0 = k0;
          expected.rows = tile.rows;
          expected.k_valid = minimum(k_pass(cmd), k - k0);
          expected.n_valid = tile.n_valid;
          expected.first = (k0 == 0);
          expected.last = (k0 + k_pass(cmd) >= k);
          exp_passes.push_back(expected);
        end
        tiles.push_back(tile);
        cmd.tiles++;
      end
    end
    cmds.push_back(cmd);
  endtask

  function automatic jm_mm_desc_t desc_of(cmd_t cmd);
    jm_mm_desc_t desc;
    desc = '0;
    desc.job.slot = SLOT_W'(cmd.job);
    desc.a_fmt = cmd.a_fmt;
    desc.b_fmt = cmd.b_fmt;
    desc.out.out_fmt = is_fp(cmd.a_fmt) ? OUT_FP32 : OUT_INT32;
    desc.a_scaled = cmd.a_scaled;
    desc.b_scaled = cmd.b_scaled;
    desc.a_trans = cmd.a_trans;
    desc.b_trans = cmd.b_trans;
    desc.a_scale_addr = SPAD_ADDR_W'(cmd.a_scale_addr);
    desc.b_scale_addr = SPAD_ADDR_W'(cmd.b_scale_addr);
    desc.sfu_fn = SFU_NONE;
    desc.m = 17'(cmd.m);
    desc.n = 17'(cmd.n);
    desc.k = 17'(cmd.k);
    desc.batch = 17'd1;
    desc.a_addr = AXI_ADDR_W'(cmd.a_addr);
    desc.b_addr = AXI_ADDR_W'(cmd.b_addr);
    desc.c_addr = AXI_ADDR_W'(cmd.c_addr);
    desc.a_stride = 24'(cmd.a_stride);
    desc.b_stride = 24'(cmd.b_stride);
    desc.c_stride = 24'(cmd.c_stride);
    return desc;
  endfunction

  // expected weight byte of a pass in array row k, column n
  function automatic logic [7:0] b_elem(exp_pass_t expected, int k, int n);
    cmd_t cmd = cmds[expected.cmd];
    if (k >= expected.k_valid || n >= expected.n_valid) begin
      return 8'h00;
    end
    if (cmd.b_trans) begin
      return stored_elem(cmd.b_addr, cmd.b_stride, expected.n0 + n, expected.k0 + k, is_fp4(cmd));
    end
    return stored_elem(cmd.b_addr, cmd.b_stride, expected.k0 + k, expected.n0 + n, is_fp4(cmd));
  endfunction

  function automatic logic [7:0] wt_byte(exp_pass_t expected, int k, int n);
    cmd_t cmd = cmds[expected.cmd];
    if (is_fp4(cmd)) begin
      return {b_elem(expected, 2 * k + 1, n)[3:0], b_elem(expected, 2 * k, n)[3:0]};
    end else if (is_split(cmd) && n >= C / 2) begin
      return b_elem(expected, R + k, n - C / 2);
    end
    return b_elem(expected, k, n);
  endfunction

  // rows of one full transpose block, the A elements of one stored line
  function automatic int tpose_block(cmd_t cmd);
    return is_fp4(cmd) ? 2 * LINE : LINE;
  endfunction

  // weight load of one pass with its B scale lines, with room to spare
  function automatic int load_cycles(cmd_t cmd);
    if (cmd.b_trans) begin
      return R + (cmd.b_scaled ? 2 * C : 0);
    end
    return ((is_fp4(cmd) || is_split(cmd)) ? 2 * R : R) + (cmd.b_scaled ? 2 * C : 0);
  endfunction

  // pass handed to the feeder
  task automatic check_pass();
    exp_pass_t expected;
    cmd_t cmd;
    live_pass_t live;
    int a_want;
    int b_want;
    if (pass_idx >= exp_passes.size()) begin
      fail("pass handed over with none expected");
      return;
    end
    expected = exp_passes[pass_idx];
    cmd = cmds[expected.cmd];
    a_want = (cmd.a_trans ? cmd.a_addr + expected.k0 * cmd.a_stride + stored(cmd, expected.m0) :
        cmd.a_addr + expected.m0 * cmd.a_stride + stored(cmd, expected.k0)) % (1 << SPAD_ADDR_W);
    b_want = (cmd.b_trans ? cmd.b_addr + expected.n0 * cmd.b_stride + stored(cmd, expected.k0) :
        cmd.b_addr + expected.k0 * cmd.b_stride + stored(cmd, expected.n0)) % (1 << SPAD_ADDR_W);
    if (is_fp(cmd.a_fmt) && (seq_feed_pass.a_scaled != cmd.a_scaled
        || seq_feed_pass.b_scaled != cmd.b_scaled
        || int'(seq_feed_pass.scale_stride) != blocks(cmd.k)
        || int'(seq_feed_pass.a_scale_addr) != (cmd.a_scale_addr + expected.m0 * blocks(cmd.k)
        + expected.k0 / 32) % (1 << SPAD_ADDR_W)
        || int'(seq_feed_pass.b_scale_addr) != (cmd.b_scale_addr + expected.n0 * blocks(cmd.k)
        + expected.k0 / 32) % (1 << SPAD_ADDR_W))) begin
      fail($sformatf("pass %0d scale fields", pass_idx));
    end
    if (int'(seq_feed_pass.a_addr) != a_want || int'(seq_feed_pass.b_addr) != b_want
        || int'(seq_feed_pass.a_stride) != cmd.a_stride
        || int'(seq_feed_pass.b_stride) != cmd.b_stride
        || int'(seq_feed_pass.rows) != expected.rows || int'(seq_feed_pass.k_valid) != expected.k_valid
        || int'(seq_feed_pass.n_valid) != expected.n_valid || seq_feed_pass.first != expected.first
        || seq_feed_pass.last != expected.last || seq_feed_pass.a_fmt != cmd.a_fmt
        || seq_feed_pass.b_fmt != cmd.b_fmt || seq_feed_pass.a_trans != cmd.a_trans
        || seq_feed_pass.b_trans != cmd.b_trans) begin
      fail($sformatf(
           "pass %0d fields: a %0h/%0h b %0h/%0h rows %0d/%0d kv %0d/%0d nv %0d/%0d",
           pass_idx,
           seq_feed_pass.a_addr,
           a_want,
           seq_feed_pass.b_addr,
           b_want,
           seq_feed_pass.rows,
           expected.rows,
           seq_feed_pass.k_valid,
           expected.k_valid,
           seq_feed_pass.n_valid,
           expected.n_valid
           ));
    end
    if (int'(seq_feed_pass.half) != tiles[expected.tile].half) begin
      fail($sformatf(
           "pass %0d half %0d, tile took %0d",
           pass_idx,
           seq_feed_pass.half,
           tiles[expected.tile].half
           ));
    end
    if (first_pass_time < 0) begin
      first_pass_time = cyc;
    end
    live.expected = pass_idx;
    live.bank = pass_count % 2;
    live.half = int'(seq_feed_pass.half);
    live.a_addr = int'(seq_feed_pass.a_addr);
    live.row = 0;
    live_passes.push_back(live);
    pass_idx++;
    pass_count++;
    passes_seen++;
  endtask

  // row launch against the expected pass, weights and spacing
  task automatic check_launch();
    live_pass_t live;
    exp_pass_t expected;
    cmd_t cmd;
    int m;
    bit tag_last;
    if (!feed_array_tag.valid) begin
      if (feed_array_tag != '0) begin
        fail("invalid row with a nonzero tag");
      end
      for (int k = 0; k < R; k++) begin
        exp_elem[(cyc+delay_of(k))%SKEW_SLOTS][k] = '0;
      end
      return;
    end

    if (first_row_time < 0) begin
      first_row_time = cyc;
    end
    rows_launched++;
    last_progress = cyc;
    if (cmd_eng_abort && cyc > abort_start) begin
      fail("valid row launched during abort");
    end
    if (live_passes.size() == 0) begin
      fail("row launched without a pass");
      return;
    end
    live = live_passes[0];
    expected = exp_passes[live.expected];
    cmd = cmds[expected.cmd];
    m = live.row;
    tag_last = expected.last && (m == expected.rows - 1);
    for (int j = 0; j < BLOCKS_MAX; j++) begin
      if (feed_array_tag.a_scale[j] != scale_byte(
              cmd.a_scaled, cmd.a_scale_addr, expected.m0 + m, expected, j
          )) begin
        fail($sformatf("row %0d of pass %0d: A scale %0d is %0h, expected %0h", m, live.expected,
                       j, feed_array_tag.a_scale[j],
                       scale_byte(cmd.a_scaled, cmd.a_scale_addr, expected.m0 + m, expected, j)));
      end
    end
    if (feed_array_tag.bank != live.bank[0] || feed_array_tag.tag.half != live.half[0]
        || int'(feed_array_tag.tag.row) != m || feed_array_tag.tag.first != expected.first
        || feed_array_tag.tag.last != tag_last || feed_array_tag.tag.a_fmt != cmd.a_fmt
        || feed_array_tag.tag.b_fmt != cmd.b_fmt) begin
      fail($sformatf(
           "row tag: bank %0d/%0d half %0d/%0d row %0d/%0d first %0d/%0d last %0d/%0d",
           feed_array_tag.bank,
           live.bank,
           feed_array_tag.tag.half,
           live.half,
           feed_array_tag.tag.row,
           m,
           feed_array_tag.tag.first,
           expected.first,
           feed_array_tag.tag.last,
           tag_last
           ));
    end

    // weights in the bank at the first row of the pass
    if (m == 0) begin
      int bad = 0;
      for (int k = 0; k < R; k++) begin
        for (int n = 0; n < C; n++) begin
          if (weight_bank[live.bank][k][n] !== wt_byte(expected, k, n)) begin
            bad++;
          end
        end
      end
      if (bad != 0) begin
        fail($sformatf(
             "pass %0d launched with %0d wrong weights in bank %0d (%s x %s, trans %0d%0d)",
             live.expected,
             bad,
             live.bank,
             cmd.a_fmt.name(),
             cmd.b_fmt.name(),
             cmd.a_trans,
             cmd.b_trans
             ));
      end
      bank_active[live.bank] = 1'b1;
    end

    // skewed elements
    for (int k = 0; k < R; k++) begin
      act_elem_t elem;
      elem = '0;
      elem.valid = 1'b1;
      elem.bank = live.bank[0];
      elem.a_fmt = cmd.a_fmt;
      elem.b_fmt = cmd.b_fmt;
      if (is_fp4(cmd)) begin
        if (2 * k < expected.k_valid) begin
          elem.data[3:0] = a_elem(cmd, expected.m0 + m, expected.k0 + 2 * k)[3:0];
        end
        if (2 * k + 1 < expected.k_valid) begin
          elem.data[7:4] = a_elem(cmd, expected.m0 + m, expected.k0 + 2 * k + 1)[3:0];
        end
      end else if (k < expected.k_valid) begin
        elem.data = a_elem(cmd, expected.m0 + m, expected.k0 + k);
      end
      if (is_split(cmd) && R + k < expected.k_valid) begin
        elem.split_data = a_elem(cmd, expected.m0 + m, expected.k0 + R + k);
      end
      exp_elem[(cyc+delay_of(k))%SKEW_SLOTS][k] = elem;
    end

    // accumulator update spacing and rate
    if (!expected.first && cyc - row_time[m] < L_ACC) begin
      fail($sformatf("row %0d updated again after %0d cycles", m, cyc - row_time[m]));
    end
    row_time[m] = cyc;
    if (cmd.a_trans) begin
      trans_rows++;
    end
    if (check_rate && prev_launch_tile == expected.tile && expected.rows >= load_cycles(cmd)
        && expected.rows >= L_ACC && (!cmd.a_trans || (expected.rows % tpose_block(cmd) == 0
        && cmd.a_addr % LINE == 0))
        && cyc != prev_launch_time + 1) begin
      bubbles++;
      fail($sformatf(
           "bubble of %0d cycles inside tile %0d (row %0d, pass %0d, %s x %s, trans %0d%0d)",
           cyc - prev_launch_time - 1,
           expected.tile,
           m,
           live.expected,
           cmd.a_fmt.name(),
           cmd.b_fmt.name(),
           cmd.a_trans,
           cmd.b_trans
           ));
    end
    prev_launch_time = cyc;
    prev_launch_tile = expected.tile;

    live_passes[0].row++;
    if (m == expected.rows - 1) begin
      bank_active[live.bank] = 1'b0;
      void'(live_passes.pop_front());
      if (expected.last) begin
        tiles[expected.tile].last_time = cyc;
      end
    end
  endtask

  task automatic check_elements();
    for (int k = 0; k < R; k++) begin
      act_elem_t want;
      want = exp_elem[cyc%SKEW_SLOTS][k];
      if (feed_array_act[k] !== want) begin
        fail($sformatf("array row %0d element %0h, expected %0h", k, feed_array_act[k], want));
      end
      exp_elem[cyc%SKEW_SLOTS][k] = '0;
    end
  endtask

  // B scales of the next pass to load, with row 0 of its weights
  task automatic check_bscale();
    exp_pass_t expected;
    cmd_t cmd;
    int bad = 0;
    if (!feed_colred_bscale.valid) begin
      return;
    end
    if (!feed_array_wt.valid || feed_array_wt.row != '0
        || feed_array_wt.bank != feed_colred_bscale.bank) begin
      fail("B scales apart from weight row 0");
    end
    if (bscale_idx >= exp_passes.size()) begin
      fail("B scales with no pass left to load");
      return;
    end
    expected = exp_passes[bscale_idx];
    cmd = cmds[expected.cmd];
    for (int n = 0; n < C; n++) begin
      for (int j = 0; j < BLOCKS_MAX; j++) begin
        logic [7:0] want = (n < expected.n_valid) ?
            scale_byte(cmd.b_scaled, cmd.b_scale_addr, expected.n0 + n, expected, j) : 8'h7F;
        if (feed_colred_bscale.scale[n][j] != want) begin
          bad++;
        end
      end
    end
    if (bad != 0) begin
      fail($sformatf("pass %0d loaded with %0d wrong B scales", bscale_idx, bad));
    end
    bscale_scales += (cmd.b_scaled ? 1 : 0);
    bscale_idx++;
  endtask

  // the three split-mode rules of the small build, in launch time
  task automatic check_split_rules();
    bit split_now;
    bit fp8_write;
    if (BUILD != JM_BUILD_SMALL) begin
      return;
    end
    split_now = feed_array_tag.valid && feed_array_tag.tag.a_fmt inside {FMT_E4M3, FMT_E5M2}
        && feed_array_tag.tag.b_fmt inside {FMT_E4M3, FMT_E5M2};
    fp8_write = feed_array_wt.valid && feed_array_wt.b_fmt inside {FMT_E4M3, FMT_E5M2};
    if (split_now && unsplit_at[(cyc+8)%16]) begin
      fail("split row launched 8 cycles after an unsplit row");
    end
    if (fp8_write && cyc - unsplit_time[feed_array_wt.bank] < 8) begin
      fail($sformatf("FP8 weights in bank %0d %0d cycles after an unsplit row", feed_array_wt.bank,
                     cyc - unsplit_time[feed_array_wt.bank]));
    end
    if (fp8_write && plain_row_at[(cyc+8)%16] == int'(feed_array_wt.row)) begin
      fail($sformatf("FP8 write to row %0d 8 cycles after another write", feed_array_wt.row));
    end
    unsplit_at[cyc%16] = feed_array_tag.valid && !split_now;
    if (feed_array_tag.valid && !split_now) begin
      unsplit_time[feed_array_tag.bank] = cyc;
    end
    plain_row_at[cyc%16] = (feed_array_wt.valid && !fp8_write) ? int'(feed_array_wt.row) : -1;
    if (split_now) begin
      split_rows++;
    end
  endtask

  task automatic check_weight_write();
    if (!feed_array_wt.valid) begin
      if (feed_array_wt != '0) begin
        fail("invalid weight write with nonzero fields");
      end
      return;
    end
    wt_writes++;
    if (bank_active[feed_array_wt.bank]) begin
      fail($sformatf("weight write to bank %0d while its pass is launching", feed_array_wt.bank));
    end
    for (int n = 0; n < C; n++) begin
      weight_bank[feed_array_wt.bank][feed_array_wt.row][n] = feed_array_wt.data[n];
    end
  endtask

  task automatic check_drain(jm_drain_t drain, int idx, string who);
    exp_tile_t tile;
    cmd_t cmd;
    int c_want;
    if (idx >= tiles.size()) begin
      fail({who, " drain with no tile expected"});
      return;
    end
    tile = tiles[idx];
    cmd = cmds[tile.cmd];
    c_want = (cmd.c_addr + tile.m0 * cmd.c_stride + 4 * tile.n0) % (1 << SPAD_ADDR_W);
    if (drain.out.out_fmt != (is_fp(cmd.a_fmt) ? OUT_FP32 : OUT_INT32)) begin
      fail({who, " drain with the wrong output format"});
    end
    if (int'(drain.n) != cmd.n || int'(drain.n0) != tile.n0) begin
      fail($sformatf("%s drain of tile %0d: n %0d/%0d n0 %0d/%0d", who, idx, drain.n, cmd.n,
                     drain.n0, tile.n0));
    end
    if (int'(drain.half) != tile.half || int'(drain.rows) != tile.rows
        || int'(drain.n_valid) != tile.n_valid || int'(drain.c_addr) != c_want
        || int'(drain.c_stride) != cmd.c_stride) begin
      fail($sformatf(
           "%s drain of tile %0d: half %0d/%0d rows %0d/%0d nv %0d/%0d c %0h/%0h",
           who,
           idx,
           drain.half,
           tile.half,
           drain.rows,
           tile.rows,
           drain.n_valid,
           tile.n_valid,
           drain.c_addr,
           c_want
           ));
    end
  endtask

  // stimulus for the next cycle
  logic next_cmd_valid;
  jm_mm_desc_t next_cmd;
  int issue_idx = 0;
  int issue_limit = 0;
  logic next_abort;
  logic [2:0] next_req_ready;
  logic [2:0] next_rsp_valid;
  spad_rsp_t [2:0] next_rsp;
  logic next_acc_ready;
  logic next_vpu_ready;
  logic [1:0] next_owned;
  logic next_vpu_done;

  task automatic monitor();
    if (seq_cmd_idle && done_cmd_idx < issue_idx && !cmd_eng_abort) begin
      fail("idle with a command outstanding");
    end
    for (int p = 0; p < 3; p++) begin
      if (feed_seq_idle && read_time[p].size() != 0) begin
        fail($sformatf("feeder idle with a read in flight on port %0d", p));
      end
    end
    if (cmd_eng_abort && !abort_seen) begin
      abort_start = cyc;
    end
    abort_seen = cmd_eng_abort;

    // handshakes of this cycle
    if (cmd_seq_mm_valid && cmd_seq_mm_ready) begin
      issue_idx++;
    end
    if (seq_acc_take_valid) begin
      int half = int'(seq_acc_take_half);
      if (acc_seq_owned[half]) begin
        fail("half taken while owned");
      end
      if (last_take_half >= 0 && half == last_take_half) begin
        fail("takes do not alternate");
      end
      last_take_half = half;
      if (take_tile_idx >= tiles.size()) begin
        fail("take with no tile expected");
      end else begin
        tiles[take_tile_idx].half = half;
        take_tile_idx++;
      end
      next_owned[half] = 1'b1;
    end
    if (seq_feed_pass_valid && seq_feed_pass_ready) begin
      check_pass();
    end

    check_launch();
    check_elements();
    check_weight_write();
    if (feed_regs_row_launch != feed_array_tag.valid) begin
      fail("row launch pulse differs from the row valid");
    end
    if (seq_dma_desc_valid) begin
      fail("unused request asserted");
    end
    check_bscale();
    check_split_rules();

    if (seq_acc_drain_valid && seq_acc_drain_ready) begin
      check_drain(seq_acc_drain, acc_drain_idx, "acc");
      acc_drain_idx++;
    end
    if (seq_vpu_drain_valid && seq_vpu_drain_ready) begin
      check_drain(seq_vpu_drain, vpu_drain_idx, "vpu");
      vpu_drain_idx++;
    end

    if (seq_cmd_done_valid) begin
      if (done_cmd_idx >= cmds.size()) begin
        fail("done with no command");
      end else begin
        cmd_t cmd = cmds[done_cmd_idx];
        if (int'(seq_cmd_done.job.slot) != cmd.job || seq_cmd_done.error) begin
          fail($sformatf("done job %0d, expected %0d", seq_cmd_done.job.slot, cmd.job));
        end
        if (tiles_done != cmd.first_tile + cmd.tiles) begin
          fail("done before every tile finished");
        end
        done_cmd_idx++;
        cmds_done++;
        last_progress = cyc;
      end
    end
    if (vpu_seq_done_valid) begin
      tiles_done++;
    end

    // scratchpad requests accepted this cycle
    for (int p = 0; p < 3; p++) begin
      if (spad_req_valid[p] && spad_req_ready[p]) begin
        read_time[p].push_back(cyc);
        read_line[p].push_back(int'(spad_req[p].line));
      end
      if (spad_req_valid[p] && !spad_req_ready[p]) begin
        stalls_seen++;
      end
    end
  endtask

  // inputs for the next cycle
  task automatic drive();
    // scratchpad, fixed latency with random refusals
    for (int p = 0; p < 3; p++) begin
      next_req_ready[p] = ($urandom % 100) >= spad_stall_pct;
      next_rsp_valid[p] = 1'b0;
      next_rsp[p] = '0;
      if (read_time[p].size() != 0 && read_time[p][0] + SPAD_RD_LAT == cyc + 1) begin
        int line = read_line[p].pop_front();
        void'(read_time[p].pop_front());
        next_rsp_valid[p] = 1'b1;
        for (int i = 0; i < LINE; i++) begin
          next_rsp[p].data[i*8+:8] = mem[(line*LINE+i)%SPAD];
        end
      end
    end

    next_acc_ready = ($urandom % 100) >= drain_stall_pct;
    next_vpu_ready = ($urandom % 100) >= drain_stall_pct;

    // release a half once its drain went out and its last row is through
    next_vpu_done  = 1'b0;
    if (cmd_eng_abort) begin
      if (acc_release_wait < 3) begin
        acc_release_wait++;
      end else begin
        next_owned  = '0;
        release_idx = (acc_drain_idx > vpu_drain_idx) ? acc_drain_idx : vpu_drain_idx;
      end
      vpu_done_time.delete();
    end else begin
      acc_release_wait = 0;
      if (release_idx < acc_drain_idx && release_idx < vpu_drain_idx
          && tiles[release_idx].last_time >= 0
          && cyc >= tiles[release_idx].last_time + acc_delay) begin
        next_owned[tiles[release_idx].half] = 1'b0;
        vpu_done_time.push_back(cyc + vpu_delay);
        release_idx++;
      end
      if (vpu_done_time.size() != 0 && vpu_done_time[0] <= cyc) begin
        void'(vpu_done_time.pop_front());
        next_vpu_done = 1'b1;
      end
    end

    // command queue, back to back
    next_cmd_valid = 1'b0;
    next_cmd = '0;
    if (!cmd_eng_abort && !next_abort && issue_idx < issue_limit) begin
      next_cmd_valid = 1'b1;
      next_cmd = desc_of(cmds[issue_idx]);
    end
  endtask

  // the testbench acts as flops on the same edge as the design
  always @(posedge clk) begin
    if (rst_n) begin
      monitor();
      drive();
      cyc++;
      if (cyc > CYCLE_LIMIT || cyc - last_progress > STALL_LIMIT) begin
        $display("ERROR watchdog at cycle %0d", cyc);
        $fatal(1, "FAIL watchdog");
      end
    end
    cmd_seq_mm_valid <= next_cmd_valid;
    cmd_seq_mm <= next_cmd;
    cmd_eng_abort <= next_abort;
    spad_req_ready <= next_req_ready;
    spad_rsp_valid <= next_rsp_valid;
    spad_rsp <= next_rsp;
    seq_acc_drain_ready <= next_acc_ready;
    seq_vpu_drain_ready <= next_vpu_ready;
    acc_seq_owned <= next_owned;
    vpu_seq_done_valid <= next_vpu_done;
    acc_seq_idle <= (next_owned == '0) && (release_idx >= acc_drain_idx);
    vpu_seq_idle <= (vpu_done_time.size() == 0) && (release_idx >= vpu_drain_idx);
  end

  task automatic wait_idle();
    int start = cyc;
    while (!(done_cmd_idx == issue_limit && seq_cmd_idle)) begin
      @(negedge clk);
      if (cyc - start > CYCLE_LIMIT) begin
        $fatal(1, "FAIL idle wait");
      end
    end
    repeat (R) @(negedge clk);
    if (live_passes.size() != 0 || pass_idx != exp_passes.size() || take_tile_idx != tiles.size()
        || acc_drain_idx != tiles.size() || vpu_drain_idx != tiles.size()) begin
      fail("work left over at idle");
    end
  endtask

  task automatic run_cmds();
    issue_limit = cmds.size();
    wait_idle();
  endtask

  // abort a running command after a random number of cycles
  task automatic run_abort(int m, int n, int k, int after);
    add_cmd(m, n, k, 1'b1);
    issue_limit = cmds.size();
    repeat (after) @(negedge clk);
    next_abort = 1'b1;
    @(negedge clk);
    while (!(seq_cmd_idle && cmd_eng_abort && acc_seq_owned == '0)) begin
      @(negedge clk);
      if (seq_cmd_done_valid) begin
        fail("done during abort");
      end
    end
    repeat (2) @(negedge clk);
    next_abort = 1'b0;

    // forget the aborted command
    if (issue_idx < issue_limit) begin
      issue_idx = issue_limit;
    end
    done_cmd_idx = cmds.size();
    pass_idx = exp_passes.size();
    bscale_idx = exp_passes.size();
    take_tile_idx = tiles.size();
    acc_drain_idx = tiles.size();
    vpu_drain_idx = tiles.size();
    release_idx = tiles.size();
    tiles_done = tiles.size();
    live_passes.delete();
    bank_active[0] = 1'b0;
    bank_active[1] = 1'b0;
    prev_launch_tile = -1;
    last_progress = cyc;
  endtask

  int seed;
  int random_cmds;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_feed build %s R %0d seed %0d", BUILD == JM_BUILD_LARGE ? "large" : "small", R,
             seed);
    for (int i = 0; i < SPAD; i++) begin
      mem[i] = 8'($urandom);
    end
    for (int i = 0; i < 16; i++) begin
      unsplit_at[i] = 1'b0;
      plain_row_at[i] = -1;
    end
    for (int i = 0; i < SKEW_SLOTS; i++) begin
      for (int k = 0; k < R; k++) begin
        exp_elem[i][k] = '0;
      end
    end
    for (int b = 0; b < 2; b++) begin
      bank_active[b] = 1'b0;
      for (int k = 0; k < R; k++) begin
        for (int n = 0; n < C; n++) begin
          weight_bank[b][k][n] = 8'hxx;
        end
      end
    end
    next_cmd_valid = 1'b0;
    next_cmd = '0;
    next_abort = 1'b0;
    next_req_ready = '0;
    next_rsp_valid = '0;
    next_rsp = '0;
    next_acc_ready = 1'b0;
    next_vpu_ready = 1'b0;
    next_owned = '0;
    next_vpu_done = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // directed shapes, no scratchpad stalls, rate checked
    $display("phase directed");
    spad_stall_pct = 0;
    drain_stall_pct = 0;
    check_rate = 1'b1;
    add_cmd(R, C, R, 1'b0);
    add_cmd(2 * R + 3, C, 3 * R, 1'b1);
    add_cmd(1, 1, 1, 1'b1);
    add_cmd(5, C + 1, 2 * R + 1, 1'b1);
    add_cmd(L_ACC - 1, C, 2 * R, 1'b1);
    add_cmd(L_ACC, C - 1, 2 * R, 1'b1);
    add_cmd(L_ACC + 1, 2, 3 * R - 1, 1'b1);
    add_cmd(ACC_HALF_ROWS + 1, 2 * C, R + 5, 1'b1);
    add_cmd(R + 1, C - 1, R - 1, 1'b1);
    run_cmds();

    // FP shapes: partial blocks, partial tiles, scales, formats changing command by command
    $display("phase fp");
    fp_pct = 100;
    add_cmd(ACC_HALF_ROWS, C, 4 * R, 1'b1);
    add_cmd(2 * R + 3, C + 3, 4 * R + 17, 1'b1);
    add_cmd(1, 1, 1, 1'b1);
    add_cmd(L_ACC - 1, C / 2 + 1, 33, 1'b1);
    add_cmd(3 * R, 2 * C + 1, 2 * R - 1, 1'b1);
    fp_pct = 0;
    add_cmd(3 * R, C, 2 * R, 1'b1);
    fp_pct = 100;
    add_cmd(4 * R, C, 6 * R + 1, 1'b1);
    fp_pct = 50;
    for (int i = 0; i < 8; i++) begin
      add_cmd(1 + ($urandom % 300), 1 + ($urandom % (2 * C)), 1 + ($urandom % (6 * R)), 1'b1);
    end
    run_cmds();

    // transposed operands, every format pair, full blocks rate checked
    $display("phase transposed");
    fp_pct = 0;
    force_fmt = 1'b1;
    for (int pair = 0; pair < 9; pair++) begin
      automatic jm_in_fmt_e a_formats[9] = '{
          FMT_INT8, FMT_INT8, FMT_UINT8, FMT_UINT8, FMT_E4M3, FMT_E4M3, FMT_E5M2, FMT_E5M2, FMT_E2M1
      };
      automatic jm_in_fmt_e b_formats[9] = '{
          FMT_INT8, FMT_UINT8, FMT_INT8, FMT_UINT8, FMT_E4M3, FMT_E5M2, FMT_E4M3, FMT_E5M2, FMT_E2M1
      };
      forced_a_fmt = a_formats[pair];
      forced_b_fmt = b_formats[pair];
      for (int mode = 1; mode < 4; mode++) begin
        a_trans_pct = (mode % 2 != 0) ? 100 : 0;
        b_trans_pct = (mode / 2 != 0) ? 100 : 0;
        if (mode == 1 + pair % 3) begin
          add_cmd(ACC_HALF_ROWS, C, 4 * R, 1'b1);
        end
        if (mode == 2) begin
          add_cmd(R, C, 6 * R, 1'b1);
        end
        add_cmd(1 + ($urandom % (2 * R)), 1 + ($urandom % (2 * C)), 1 + ($urandom % (5 * R)),
                1'b1);
      end
    end
    force_fmt = 1'b0;
    fp_pct = 50;
    a_trans_pct = 60;
    b_trans_pct = 60;
    add_cmd(1, 1, 1, 1'b1);
    add_cmd(R + 1, C - 1, R - 1, 1'b1);
    add_cmd(2 * R + 3, C + 3, 4 * R + 17, 1'b1);
    add_cmd(L_ACC - 1, C / 2 + 1, 33, 1'b1);
    add_cmd(ACC_HALF_ROWS + 3 * R + 5, C + 1, 2 * R + 1, 1'b1);
    add_cmd(4 * LINE - 1, 2 * C + 1, 3 * R, 1'b1);
    run_cmds();

    // DR-9: transposed operands while the scratchpad refuses feeder requests
    $display("phase dr9");
    check_rate = 1'b0;
    a_trans_pct = 100;
    b_trans_pct = 50;
    for (int level = 0; level < 3; level++) begin
      spad_stall_pct = 30 + 25 * level;
      for (int i = 0; i < 3; i++) begin
        add_cmd(1 + ($urandom % 600), 1 + ($urandom % (2 * C)), 1 + ($urandom % (4 * R)), 1'b1);
      end
      run_cmds();
    end
    spad_stall_pct = 0;
    check_rate = 1'b1;
    add_cmd(ACC_HALF_ROWS, 2 * C, 4 * R, 1'b1);
    run_cmds();
    a_trans_pct = 25;
    b_trans_pct = 25;

    // random shapes under scratchpad and drain contention
    $display("phase contention");
    fp_pct = 50;
    spad_stall_pct = 30;
    drain_stall_pct = 50;
    acc_delay = 40;
    vpu_delay = 20;
    check_rate = 1'b0;
    random_cmds = (BUILD == JM_BUILD_LARGE) ? 10 : 16;
    for (int i = 0; i < random_cmds; i++) begin
      automatic int m = 1 + ($urandom % 700);
      automatic int n = 1 + ($urandom % (3 * C + 5));
      automatic int k = 1 + ($urandom % (4 * R + 3));
      if ($urandom % 3 == 0) begin
        m = 1 + ($urandom % 40);
      end
      add_cmd(m, n, k, 1'b1);
    end
    run_cmds();

    // heavy contention, long K and more than two M tiles
    $display("phase heavy");
    spad_stall_pct  = 70;
    drain_stall_pct = 80;
    add_cmd(1 + ($urandom % 64), 1 + ($urandom % C), 6 * R + 1 + ($urandom % R), 1'b1);
    add_cmd(2 * ACC_HALF_ROWS + 1 + ($urandom % 100), 1 + ($urandom % C), 1 + ($urandom % R), 1'b1);
    add_cmd(1 + ($urandom % 30), 2 * C + 1, 2 * R, 1'b1);
    run_cmds();

    // random shapes without stalls, rate checked
    $display("phase streaming");
    spad_stall_pct = 0;
    drain_stall_pct = 0;
    acc_delay = 8;
    vpu_delay = 4;
    check_rate = 1'b1;
    add_cmd(ACC_HALF_ROWS, 2 * C, 4 * R, 1'b1);
    for (int i = 0; i < 4; i++) begin
      add_cmd(R + ($urandom % 600), 1 + ($urandom % (2 * C)), 1 + ($urandom % (4 * R)), 1'b1);
    end
    run_cmds();

    // aborts at random points, each followed by a clean command
    $display("phase abort");
    spad_stall_pct = 20;
    drain_stall_pct = 20;
    check_rate = 1'b0;
    for (int i = 0; i < 4; i++) begin
      run_abort(100 + ($urandom % 600), 1 + ($urandom % (2 * C)), 1 + ($urandom % (3 * R)),
                5 + ($urandom % 400));
      add_cmd(1 + ($urandom % 100), 1 + ($urandom % C), 1 + ($urandom % (2 * R)), 1'b1);
      run_cmds();
    end

    $display("first row launched %0d cycles after the first pass",
             first_row_time - first_pass_time);
    $display("rows %0d passes %0d tiles %0d commands %0d weight writes %0d", rows_launched,
             passes_seen, tiles_done, cmds_done, wt_writes);
    $display("request stalls %0d bubbles %0d cycles %0d", stalls_seen, bubbles, cyc);
    $display("scaled weight loads %0d split rows %0d transposed rows %0d", bscale_scales,
             split_rows, trans_rows);
    if (errors != 0 || cmds_done == 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
