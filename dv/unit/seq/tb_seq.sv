module tb_seq
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_SMALL
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int R = cfg::ROWS;
  localparam int C = cfg::COLS;
  localparam int SPAD = cfg::SPAD_BYTES;
  localparam int LINE = cfg::LINE_BYTES;
  localparam int TILE_MIN = (BUILD == JM_BUILD_SMALL) ? 32 : 64;
  localparam int COMMANDS = 40;
  localparam longint MEM_BASE = 64'h1000_0000;

  logic clk = 1'b0;
  // reset falls at time 0, so that the asynchronous flops see an edge before the first clock
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  always #5 clk = !clk;

  // sequencer ports
  logic cmd_seq_mm_valid;
  logic cmd_seq_mm_ready;
  jm_mm_desc_t cmd_seq_mm;
  logic seq_cmd_done_valid;
  jm_done_t seq_cmd_done;
  logic cmd_eng_abort;
  logic seq_cmd_idle;
  logic seq_dma_desc_valid;
  logic seq_dma_desc_ready;
  jm_dma_desc_t seq_dma_desc;
  logic dma_seq_done_valid;
  jm_done_t dma_seq_done;
  logic seq_feed_pass_valid;
  logic seq_feed_pass_ready;
  jm_pass_t seq_feed_pass;
  logic feed_seq_idle;
  logic feed_seq_row_launch;
  logic feed_seq_wt_loaded;
  jm_release_t [SEQ_RELEASES-1:0] seq_sb_release;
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
  logic vpu_seq_row_done;
  logic vpu_seq_idle;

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
      .seq_dma_desc_ready (seq_dma_desc_ready),
      .seq_dma_desc       (seq_dma_desc),
      .dma_seq_done_valid (dma_seq_done_valid),
      .dma_seq_done       (dma_seq_done),
      .seq_feed_pass_valid(seq_feed_pass_valid),
      .seq_feed_pass_ready(seq_feed_pass_ready),
      .seq_feed_pass      (seq_feed_pass),
      .feed_seq_idle      (feed_seq_idle),
      .feed_seq_row_launch(feed_seq_row_launch),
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
      .vpu_seq_row_done   (vpu_seq_row_done),
      .vpu_seq_idle       (vpu_seq_idle)
  );

  // memories, memory bytes not yet written read as a hash of the address
  logic [7:0] spad[SPAD];
  logic [7:0] mem[longint];

  function automatic logic [7:0] mem_byte(longint addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'((addr * 2654435761) >> 13);
  endfunction

  // expected tiles and passes
  typedef struct {
    int cmd;
    int batch;
    int m0;
    int n0;
    int k0;
    int rows;
    int k_valid;
    int n_valid;
    bit first;
    bit last;
  } pass_t;

  typedef struct {
    int cmd;
    int batch;
    int m0;
    int n0;
    int rows;
    int n_valid;
  } tile_t;

  jm_mm_desc_t cur;
  jm_mm_desc_t cmds[int];
  pass_t exp_passes[$];
  tile_t exp_tiles[$];
  pass_t live_passes[$];
  // rows and weight loads still due per command, and release beats seen
  int rows_due[int];
  int loads_due[int];
  bit final_handed[int];
  int release_owner[int];
  int release_beats[int];
  int released_commands = 0;
  jm_pass_t live_fields[$];
  int errors = 0;
  int first_error_cycle = 0;
  int cyc = 0;
  int done_count = 0;
  jm_done_t last_done;
  int checked_rows = 0;
  int stored_tiles = 0;
  int requests = 0;
  int resident_commands = 0;
  int error_commands = 0;
  int abort_commands = 0;
  int ramp_tiles = 0;

  function automatic void fail(string text);
    if (errors == 0) first_error_cycle = cyc;
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, text);
  endfunction

  function automatic int out_bytes(jm_out_fmt_e fmt);
    return (fmt == OUT_INT32 || fmt == OUT_FP32) ? 4 : (fmt == OUT_BF16) ? 2 : 1;
  endfunction

  function automatic bit split_mode(jm_mm_desc_t mm);
    return (BUILD == JM_BUILD_SMALL) && (mm.a_fmt == FMT_E4M3 || mm.a_fmt == FMT_E5M2);
  endfunction

  function automatic bit fp4(jm_mm_desc_t mm);
    return mm.a_fmt == FMT_E2M1;
  endfunction

  function automatic int k_pass(jm_mm_desc_t mm);
    return (split_mode(mm) || fp4(mm)) ? 2 * R : R;
  endfunction

  // bytes of a stored row of count elements, and the byte that holds element index
  function automatic int row_bytes(jm_mm_desc_t mm, int count);
    return fp4(mm) ? (count + 1) / 2 : count;
  endfunction

  function automatic int elem_byte(jm_mm_desc_t mm, int index);
    return fp4(mm) ? index / 2 : index;
  endfunction

  function automatic int line_round(int bytes);
    return (bytes + LINE - 1) / LINE * LINE;
  endfunction

  function automatic int n_tile(jm_mm_desc_t mm);
    return split_mode(mm) ? C / 2 : C;
  endfunction

  function automatic int at_least_line(int bytes);
    return bytes > LINE ? bytes : LINE;
  endfunction

  // staging need of the specification at tile t and group g passes
  function automatic longint need(jm_mm_desc_t mm, int t, int g);
    longint total = 0;
    int kg = g * k_pass(mm);
    if (mm.a_mem)
      total += mm.a_trans ? kg * at_least_line(row_bytes(mm, t)) :
          t * at_least_line(row_bytes(mm, kg));
    if (mm.b_mem)
      total += mm.b_trans ? n_tile(mm) * at_least_line(row_bytes(mm, kg)) :
          kg * at_least_line(row_bytes(mm, n_tile(mm)));
    if (mm.c_mem) total += t * at_least_line(n_tile(mm) * out_bytes(mm.out.out_fmt));
    return 2 * total;
  endfunction

  // A stays resident at the largest tile height where all of it fits beside B and C
  function automatic int resident_rows(jm_mm_desc_t mm);
    longint whole;
    int m_pow = 1;
    int pick = 0;
    if (!mm.a_mem || mm.a_trans) return 0;
    whole = longint'(mm.m) * line_round(row_bytes(mm, int'(mm.k)));
    while (m_pow < int'(mm.m)) m_pow *= 2;
    mm.a_mem = 0;
    for (int c = TILE_MIN; c <= ACC_HALF_ROWS; c *= 2)
      if (whole + need(mm, c, 1) <= longint'(mm.staging_bytes) && (c == TILE_MIN || c <= m_pow))
        pick = c;
    return pick;
  endfunction

  // B held for a whole N tile
  function automatic bit b_panel(jm_mm_desc_t mm, int t);
    longint whole = longint'(mm.m) * line_round(row_bytes(mm, int'(mm.k)));
    longint panel = mm.b_trans ? longint'(n_tile(mm)) * line_round(row_bytes(mm, int'(mm.k)))
                               : longint'(mm.k) * at_least_line(row_bytes(mm, n_tile(mm)));
    longint c_bytes = mm.c_mem ? 2 * t * at_least_line(n_tile(mm) * out_bytes(mm.out.out_fmt)) : 0;
    return mm.b_mem && whole + c_bytes + 2 * panel <= longint'(mm.staging_bytes);
  endfunction

  // passes per K group and N tiles per B panel (0 when B is not held in panels)
  function automatic int group_passes(jm_mm_desc_t mm, int t);
    longint room = mm.staging_bytes;
    int pick = 1;
    if (resident_rows(mm) != 0) begin
      room -= longint'(mm.m) * line_round(row_bytes(mm, int'(mm.k)));
      mm.a_mem = 0;
    end
    for (int g = 1; g <= 8; g *= 2) if (need(mm, t, g) <= room) pick = g;
    return pick;
  endfunction

  function automatic int panel_tiles(jm_mm_desc_t mm, int t);
    longint room = mm.staging_bytes;
    longint beside;
    int g = group_passes(mm, t);
    int tiles = (int'(mm.n) + n_tile(mm) - 1) / n_tile(mm);
    int pick = 0;
    if (!mm.b_mem) return 0;
    if (resident_rows(mm) != 0) begin
      room -= longint'(mm.m) * line_round(row_bytes(mm, int'(mm.k)));
      mm.a_mem = 0;
    end
    mm.b_mem = 0;
    beside = need(mm, t, g);
    for (int p = 1; p <= (mm.b_trans ? 1 : 4); p *= 2) begin
      longint panel = mm.b_trans ? longint'(n_tile(mm)) * line_round(row_bytes(mm, int'(mm.k)))
                                 : longint'(mm.k) * at_least_line(row_bytes(mm, p * n_tile(mm)));
      if (beside + 2 * panel <= room && (p == 1 || p < tiles)) pick = p;
    end
    return pick;
  endfunction

  function automatic int tile_rows(jm_mm_desc_t mm);
    int t = TILE_MIN;
    int m_pow = 1;
    if (!(mm.a_mem || mm.b_mem || mm.c_mem)) return ACC_HALF_ROWS;
    if (resident_rows(mm) != 0) return resident_rows(mm);
    while (m_pow < int'(mm.m)) m_pow *= 2;
    for (int c = TILE_MIN; c <= ACC_HALF_ROWS; c *= 2) begin
      if (need(mm, c, 1) <= longint'(mm.staging_bytes) && c <= m_pow) t = c;
    end
    return t;
  endfunction

  function automatic longint a_source(jm_mm_desc_t mm, int batch, int m, int k);
    longint base = longint'(mm.a_addr) + longint'(batch) * longint'(mm.a_batch_stride);
    return mm.a_trans ? base + longint'(k) * mm.a_stride + elem_byte(mm, m) :
        base + longint'(m) * mm.a_stride + elem_byte(mm, k);
  endfunction

  function automatic longint b_source(jm_mm_desc_t mm, int batch, int k, int n);
    longint base = longint'(mm.b_addr) + longint'(batch) * longint'(mm.b_batch_stride);
    return mm.b_trans ? base + longint'(n) * mm.b_stride + elem_byte(mm, k) :
        base + longint'(k) * mm.b_stride + elem_byte(mm, n);
  endfunction

  function automatic longint c_place(jm_mm_desc_t mm, int batch, int m, int n);
    return longint'(mm.c_addr) + longint'(batch) * longint'(mm.c_batch_stride) +
        longint'(m) * mm.c_stride + longint'(n) * out_bytes(mm.out.out_fmt);
  endfunction

  function automatic logic [7:0] operand(bit in_memory, longint addr);
    return in_memory ? mem_byte(addr) : spad[int'(addr) % SPAD];
  endfunction

  function automatic logic [7:0] c_pattern(int index, int batch, int m, int n, int byte_index);
    return 8'(index * 29 + batch * 71 + m * 13 + n * 5 + byte_index * 3 + 1);
  endfunction

  // reference loop nest, the last N tile of a batch halving its tiles towards the floor when
  // a tile has more than 8 passes, or in sub-tiles with a resident A and B needing no reads
  function automatic void expect_command(jm_mm_desc_t mm, int index);
    int t_all = tile_rows(mm);
    bit hold = resident_rows(mm) != 0;
    int floor_rows = (fp4(mm) && mm.a_trans) ? 2 * TILE_MIN : TILE_MIN;
    int kp = k_pass(mm);
    int nt = n_tile(mm);
    bit halving = int'(mm.k) > 8 * kp;
    bit last_short = hold && !halving && (!mm.b_mem || b_panel(mm, t_all));
    if (hold) resident_commands++;
    for (int b = 0; b < int'(mm.batch); b++) begin
      for (int n0 = 0; n0 < int'(mm.n); n0 += nt) begin
        int t;
        t = ((hold && n0 == 0) || (last_short && n0 + nt >= int'(mm.n))) ? TILE_MIN : t_all;
        for (int m0 = 0; m0 < int'(mm.m); m0 += t) begin
          tile_t tile;
          if (halving && n0 + nt >= int'(mm.n) && int'(mm.m) - m0 < 2 * t && t > floor_rows) begin
            t = t / 2;
            ramp_tiles++;
          end
          tile.cmd = index;
          tile.batch = b;
          tile.m0 = m0;
          tile.n0 = n0;
          tile.rows = (int'(mm.m) - m0 < t) ? int'(mm.m) - m0 : t;
          tile.n_valid = (int'(mm.n) - n0 < nt) ? int'(mm.n) - n0 : nt;
          exp_tiles.push_back(tile);
          for (int k0 = 0; k0 < int'(mm.k); k0 += kp) begin
            pass_t pass;
            pass.cmd = index;
            pass.batch = b;
            pass.m0 = m0;
            pass.n0 = n0;
            pass.k0 = k0;
            pass.rows = tile.rows;
            pass.n_valid = tile.n_valid;
            pass.k_valid = (int'(mm.k) - k0 < kp) ? int'(mm.k) - k0 : kp;
            pass.first = (k0 == 0);
            pass.last = (k0 + kp >= int'(mm.k));
            exp_passes.push_back(pass);
          end
        end
      end
    end
  endfunction

  // pass acceptance against the reference order
  always @(posedge clk) begin
    if (rst_n && !cmd_eng_abort && seq_feed_pass_valid && seq_feed_pass_ready) begin
      if (exp_passes.size() == 0) begin
        fail("pass with none expected");
      end else begin
        pass_t want;
        want = exp_passes.pop_front();
        if (int'(seq_feed_pass.rows) != want.rows || int'(seq_feed_pass.k_valid) != want.k_valid
            || int'(seq_feed_pass.n_valid) != want.n_valid || seq_feed_pass.first != want.first
            || seq_feed_pass.last != want.last)
          fail($sformatf("pass b%0d m0 %0d n0 %0d k0 %0d: rows %0d k_valid %0d n_valid %0d",
                         want.batch, want.m0, want.n0, want.k0, seq_feed_pass.rows,
                         seq_feed_pass.k_valid, seq_feed_pass.n_valid));
        live_passes.push_back(want);
        live_fields.push_back(seq_feed_pass);
        rows_due[want.cmd] += want.rows;
        loads_due[want.cmd]++;
        release_owner[int'(u_seq.cmd_q.job.id)] = want.cmd;
        if (exp_passes.size() == 0 || exp_passes[0].cmd != want.cmd) final_handed[want.cmd] = 1'b1;
      end
    end
  end

  // feeder stub, reads the operands of a row when it launches it
  int launch_row = 0;
  logic feed_random;
  logic acc_random;
  logic dma_random;
  always @(posedge clk) begin
    feed_random <= perf || $urandom_range(0, 3) != 0;
    acc_random <= perf || $urandom_range(0, 2) != 0;
    dma_random <= perf || $urandom_range(0, 3) != 0;
  end
  assign seq_feed_pass_ready = (live_passes.size() < 4) && feed_random;
  assign feed_seq_idle = (live_passes.size() == 0);

  task automatic check_row(pass_t want, jm_pass_t got, int m);
    jm_mm_desc_t cur = cmds[want.cmd];
    for (int k = 0; k < want.k_valid; k++) begin
      int addr = got.a_trans ? int'(got.a_addr) + k * int'(got.a_stride) + elem_byte(cur, m)
                             : int'(got.a_addr) + m * int'(got.a_stride) + elem_byte(cur, k);
      logic [7:0] ref_byte = operand(cur.a_mem, a_source(cur, want.batch, want.m0 + m,
                                                         want.k0 + k));
      if (spad[addr % SPAD] != ref_byte)
        fail($sformatf("A b%0d m %0d k %0d read %02x, expected %02x", want.batch, want.m0 + m,
                       want.k0 + k, spad[addr % SPAD], ref_byte));
    end
    if (m == 0) begin
      for (int k = 0; k < want.k_valid; k++) begin
        for (int n = 0; n < want.n_valid; n++) begin
          int addr = got.b_trans ? int'(got.b_addr) + n * int'(got.b_stride) + elem_byte(cur, k)
                                 : int'(got.b_addr) + k * int'(got.b_stride) + elem_byte(cur, n);
          logic [7:0] ref_byte = operand(cur.b_mem, b_source(cur, want.batch, want.k0 + k,
                                                             want.n0 + n));
          if (spad[addr % SPAD] != ref_byte)
            fail($sformatf("B b%0d k %0d n %0d read %02x, expected %02x", want.batch,
                           want.k0 + k, want.n0 + n, spad[addr % SPAD], ref_byte));
        end
      end
    end
  endtask

  // weights load into two banks ahead of the launch, and a pass launches once loaded
  int loaded_ahead = 0;

  always @(posedge clk) begin
    feed_seq_row_launch <= 1'b0;
    feed_seq_wt_loaded <= 1'b0;
    if (cmd_eng_abort) begin
      live_passes.delete();
      live_fields.delete();
      launch_row = 0;
      loaded_ahead = 0;
    end else begin
      if (loaded_ahead != 0 && (perf || $urandom_range(0, 4) != 0)) begin
        check_row(live_passes[0], live_fields[0], launch_row);
        checked_rows++;
        feed_seq_row_launch <= 1'b1;
        rows_due[live_passes[0].cmd]--;
        launch_row++;
        if (launch_row == live_passes[0].rows) begin
          void'(live_passes.pop_front());
          void'(live_fields.pop_front());
          launch_row = 0;
          loaded_ahead--;
        end
      end
      if (loaded_ahead < live_passes.size() && loaded_ahead < 2
          && (perf || $urandom_range(0, 2) != 0)) begin
        feed_seq_wt_loaded <= 1'b1;
        loads_due[live_passes[loaded_ahead].cmd]--;
        loaded_ahead++;
      end
    end
  end

  // A with its scales is released once every row is launched, B with its scales once every
  // weight tile is loaded, and only after the last pass of the command was handed over
  logic [SEQ_RELEASES-1:0] release_second_q;

  always @(posedge clk) begin
    if (!rst_n || cmd_eng_abort) begin
      release_second_q <= '0;
    end else begin
      for (int side = 0; side < SEQ_RELEASES; side++) begin
        if (seq_sb_release[side].valid) begin
          int id;
          int index;
          logic [SB_REGION_W-1:0] want;
          id = int'(seq_sb_release[side].id);
          index = release_owner.exists(id) ? release_owner[id] : -1;
          want = (side == 0) ? (release_second_q[side] ? REGION_MM_A_SCALE : REGION_MM_A) :
              (release_second_q[side] ? REGION_MM_B_SCALE : REGION_MM_B);
          release_second_q[side] <= !release_second_q[side];
          if (index < 0 || !final_handed.exists(index))
            fail($sformatf("release of id %0d before the last pass of its command", id));
          else if (side == 0 && rows_due[index] != 0)
            fail($sformatf("A of command %0d released with %0d rows not launched", index,
                           rows_due[index]));
          else if (side == 1 && loads_due[index] != 0)
            fail($sformatf("B of command %0d released with %0d passes not loaded", index,
                           loads_due[index]));
          if (seq_sb_release[side].region != want)
            fail($sformatf("release of command %0d names region %0d, expected %0d", index,
                           seq_sb_release[side].region, want));
          if (index >= 0) release_beats[index] = release_beats.exists(index) ?
              release_beats[index] + 1 : 1;
        end else if (release_second_q[side]) begin
          fail("release of an operand region without its scales");
          release_second_q[side] <= 1'b0;
        end
      end
    end
  end

  task automatic check_releases(int index);
    int beats = release_beats.exists(index) ? release_beats[index] : 0;
    if (beats != 2 * SEQ_RELEASES)
      fail($sformatf("command %0d gave %0d release beats, expected %0d", index, beats,
                     2 * SEQ_RELEASES));
    released_commands++;
  endtask

  // timing stubs of the rate run: a drain takes rows x C / L cycles, a DMA request takes the
  // latency and then its bytes at the bus width, or less when its rows are short bursts with
  // 64 reads or 32 writes in flight
  bit perf = 0;
  int latency = 200;
  longint acc_busy_until = 0;
  longint acc_release[ACC_HALVES];
  longint read_free = 0;
  longint write_free = 0;
  longint last_due = 0;
  longint dma_due[$];

  function automatic int drain_cycles(jm_drain_t drain);
    return int'(drain.rows) * C / cfg::LANES;
  endfunction

  function automatic longint request_due(jm_dma_desc_t desc);
    longint bytes = longint'(desc.count1) * longint'(desc.row_bytes);
    longint burst = (desc.row_bytes > 1024) ? 1024 : longint'(desc.row_bytes);
    longint rate_milli = ((desc.store ? 32 : 64) * burst * 1000) / latency;
    longint start;
    longint finish;
    if (rate_milli > cfg::AXI_STRB_W * 1000) rate_milli = cfg::AXI_STRB_W * 1000;
    if (desc.store) begin
      start = (write_free > cyc) ? write_free : cyc;
      finish = start + (bytes * 1000 + rate_milli - 1) / rate_milli;
      write_free = finish;
      finish += latency;
    end else begin
      start = (read_free > cyc + latency) ? read_free : cyc + latency;
      finish = start + (bytes * 1000 + rate_milli - 1) / rate_milli;
      read_free = finish;
    end
    if (finish < last_due) finish = last_due;
    last_due = finish;
    return finish;
  endfunction

  // accumulator stub, a half stays owned from its take to its drain
  assign seq_acc_drain_ready = acc_random;
  assign acc_seq_idle = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_seq_owned <= '0;
    end else if (cmd_eng_abort) begin
      acc_seq_owned <= '0;
    end else begin
      if (seq_acc_take_valid) acc_seq_owned[seq_acc_take_half] <= 1'b1;
      if (seq_acc_drain_valid && seq_acc_drain_ready && !perf)
        acc_seq_owned[seq_acc_drain.half] <= 1'b0;
      if (seq_acc_drain_valid && seq_acc_drain_ready && perf) begin
        acc_busy_until = (acc_busy_until > cyc ? acc_busy_until : cyc) + drain_cycles(seq_acc_drain);
        acc_release[seq_acc_drain.half] = acc_busy_until;
      end
      for (int h = 0; h < ACC_HALVES; h++)
        if (perf && acc_seq_owned[h] && acc_release[h] != 0 && cyc >= acc_release[h]) begin
          acc_seq_owned[h] <= 1'b0;
          acc_release[h] = 0;
        end
    end
  end

  // post-processor stub, writes C a row at a time and reports every row, the rows of C bound
  // for memory are remembered until a store takes them
  jm_drain_t vpu_queue[$];
  tile_t vpu_tiles[$];
  int vpu_wait = 0;
  int vpu_row = 0;
  bit drained_rows[int];
  assign seq_vpu_drain_ready = (vpu_queue.size() < 2);
  assign vpu_seq_idle = (vpu_queue.size() == 0);

  always @(posedge clk) begin
    vpu_seq_done_valid <= 1'b0;
    vpu_seq_row_done <= 1'b0;
    if (cmd_eng_abort) begin
      vpu_queue.delete();
      vpu_tiles.delete();
      drained_rows.delete();
      vpu_row = 0;
      vpu_wait = 0;
    end else begin
      if (seq_vpu_drain_valid && seq_vpu_drain_ready) begin
        if (exp_tiles.size() == 0) begin
          fail("drain with no tile expected");
        end else begin
          tile_t tile;
          tile = exp_tiles.pop_front();
          if (int'(seq_vpu_drain.rows) != tile.rows || int'(seq_vpu_drain.n_valid) != tile.n_valid
              || int'(seq_vpu_drain.n0) != tile.n0)
            fail($sformatf("drain rows %0d n_valid %0d n0 %0d, expected %0d %0d %0d",
                           seq_vpu_drain.rows, seq_vpu_drain.n_valid, seq_vpu_drain.n0,
                           tile.rows, tile.n_valid, tile.n0));
          vpu_queue.push_back(seq_vpu_drain);
          vpu_tiles.push_back(tile);
        end
      end
      if (vpu_queue.size() != 0) begin
        if (vpu_wait == 0) begin
          jm_drain_t drain;
          tile_t tile;
          int ob;
          int row_addr;
          drain = vpu_queue[0];
          tile = vpu_tiles[0];
          ob = out_bytes(drain.out.out_fmt);
          row_addr = (int'(drain.c_addr) + vpu_row * int'(drain.c_stride)) % SPAD;
          for (int n = 0; n < tile.n_valid; n++)
            for (int j = 0; j < ob; j++)
              spad[(row_addr + n * ob + j) % SPAD] = c_pattern(tile.cmd, tile.batch, tile.m0 + vpu_row,
                                                               tile.n0 + n, j);
          if (cmds[tile.cmd].c_mem) drained_rows[row_addr] = 1'b1;
          vpu_seq_row_done <= 1'b1;
          vpu_row++;
          if (vpu_row == tile.rows) begin
            void'(vpu_queue.pop_front());
            void'(vpu_tiles.pop_front());
            vpu_row = 0;
            vpu_seq_done_valid <= 1'b1;
            vpu_wait = perf ? 20 + C / cfg::LANES - 1 : $urandom_range(2, 40);
          end else begin
            vpu_wait = perf ? C / cfg::LANES - 1 : $urandom_range(0, 3);
          end
        end else begin
          vpu_wait--;
        end
      end
    end
  end

  // B requests of each command, a panel request is K rows of up to its N tiles
  int b_requests[int];
  int panel_commands = 0;

  function automatic void count_b_request(jm_dma_desc_t desc);
    int index = int'(desc.job.slot);
    jm_mm_desc_t mm = cmds[index];
    longint low = longint'(mm.b_addr);
    longint high = low + longint'(mm.batch) * longint'(mm.b_batch_stride);
    int p = panel_tiles(mm, tile_rows(mm));
    if (!mm.b_mem || longint'(desc.mem_addr) < low || longint'(desc.mem_addr) >= high) return;
    if (!b_requests.exists(index)) b_requests[index] = 0;
    b_requests[index]++;
    if (p != 0 && !mm.b_trans && (int'(desc.count1) != int'(mm.k)
        || int'(desc.row_bytes) > row_bytes(mm, p * n_tile(mm))))
      fail($sformatf("B panel request of %0d rows of %0d bytes, expected %0d rows of up to %0d",
                     desc.count1, desc.row_bytes, mm.k, row_bytes(mm, p * n_tile(mm))));
  endfunction

  function automatic int b_requests_expected(jm_mm_desc_t mm);
    int tiles = (int'(mm.n) + n_tile(mm) - 1) / n_tile(mm);
    int p = panel_tiles(mm, tile_rows(mm));
    if (!mm.b_mem || p == 0) return -1;
    return int'(mm.batch) * ((tiles + p - 1) / p);
  endfunction

  // DMA stub, in order, with one injected error response when asked
  jm_dma_desc_t dma_queue[$];
  int dma_wait = 0;
  int error_at = -1;
  jm_dma_desc_t error_desc;
  assign seq_dma_desc_ready = cmd_eng_abort || (dma_queue.size() < 6 && dma_random);

  // A failed command must have no descriptor left in the stub when its done arrives, and must
  // offer none after it.
  int failed_slot = -1;
  int queued_failures = 0;

  function automatic int queued_of(int slot);
    int count = 0;
    foreach (dma_queue[i]) if (int'(dma_queue[i].job.slot) == slot) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    dma_seq_done_valid <= 1'b0;
    dma_seq_done <= '0;
    if (rst_n && seq_cmd_done_valid && seq_cmd_done.error && !cmd_eng_abort) begin
      failed_slot = int'(seq_cmd_done.job.slot);
      if (queued_of(failed_slot) != 0)
        fail($sformatf("command %0d failed with %0d of its descriptors still in the DMA",
                       failed_slot, queued_of(failed_slot)));
    end
    if (cmd_eng_abort) begin
      dma_queue.delete();
      dma_due.delete();
      failed_slot = -1;
    end else begin
      if (seq_dma_desc_valid && seq_dma_desc_ready && int'(seq_dma_desc.job.slot) == failed_slot)
        fail($sformatf("command %0d offered a descriptor after its failure", failed_slot));
      if (seq_dma_desc_valid && seq_dma_desc_ready && seq_dma_desc.store) begin
        for (int r = 0; r < int'(seq_dma_desc.count1); r++) begin
          int s;
          s = (int'(seq_dma_desc.spad_addr) + r * int'(seq_dma_desc.spad_stride1)) % SPAD;
          if (!drained_rows.exists(s))
            fail($sformatf("store of scratchpad row %0h before the post-processor wrote it", s));
          else drained_rows.delete(s);
        end
      end
      if (seq_dma_desc_valid && seq_dma_desc_ready && !seq_dma_desc.store)
        count_b_request(seq_dma_desc);
      if (seq_dma_desc_valid && seq_dma_desc_ready) begin
        dma_queue.push_back(seq_dma_desc);
        if (perf) dma_due.push_back(request_due(seq_dma_desc));
      end
      if (dma_queue.size() != 0) begin
        if (perf ? (cyc >= dma_due[0]) : (dma_wait == 0)) begin
          jm_dma_desc_t desc;
          desc = dma_queue.pop_front();
          if (perf) void'(dma_due.pop_front());
          dma_seq_done_valid <= 1'b1;
          dma_seq_done.job <= desc.job;
          if (requests == error_at) begin
            error_desc = desc;
            if (queued_of(int'(desc.job.slot)) != 0) queued_failures++;
            dma_seq_done.error <= 1'b1;
            dma_seq_done.cause <= desc.store ? CAUSE_WRITE_SLVERR : CAUSE_READ_DECERR;
            dma_seq_done.addr <= desc.mem_addr;
          end else begin
            for (int r = 0; r < int'(desc.count1); r++) begin
              for (int j = 0; j < int'(desc.row_bytes); j++) begin
                longint m;
                int s;
                m = longint'(desc.mem_addr) + longint'(r) * desc.mem_stride1 + j;
                s = (int'(desc.spad_addr) + r * int'(desc.spad_stride1) + j) % SPAD;
                if (desc.store) mem[m] = spad[s];
                else spad[s] = mem_byte(m);
              end
            end
          end
          requests++;
          dma_wait = $urandom_range(0, 30);
        end else begin
          dma_wait--;
        end
      end
    end
  end

  // commands taken by the sequencer, counted at the clock edge
  int accepted = 0;

  always @(posedge clk) if (cmd_seq_mm_valid && cmd_seq_mm_ready) accepted++;

  task automatic submit(jm_mm_desc_t mm);
    int target = accepted + 1;
    cmd_seq_mm <= mm;
    cmd_seq_mm_valid <= 1'b1;
    while (accepted < target) @(posedge clk);
    cmd_seq_mm_valid <= 1'b0;
    @(posedge clk);
  endtask

  // done of a command, and the first prefetch of each job
  int done_cycle[int];
  int first_request[int];
  jm_done_t done_log[$];

  always @(posedge clk) begin
    if (rst_n && seq_cmd_done_valid) begin
      done_count++;
      last_done = seq_cmd_done;
      done_cycle[int'(seq_cmd_done.job.slot)] = cyc;
      done_log.push_back(seq_cmd_done);
    end
    if (rst_n && seq_dma_desc_valid && seq_dma_desc_ready && !seq_dma_desc.store
        && !first_request.exists(int'(seq_dma_desc.job.slot)))
      first_request[int'(seq_dma_desc.job.slot)] = cyc;
  end

  always @(posedge clk) cyc++;

  // cycle watchdog, so that a hang fails the run instead of running into the wall clock
  localparam int WATCHDOG_CYCLES = 20_000_000;

  // A failing run stops this long after its first error. The waits for done and idle would
  // otherwise let a hang behind the error run on to the watchdog.
  localparam int ERROR_TAIL_CYCLES = 20_000;

  always @(posedge clk) begin
    if (cyc >= WATCHDOG_CYCLES) begin
      $display("ERROR cycle %0d: watchdog, the run did not end", cyc);
      $display("FAIL tb_seq");
      $fatal(1, "FAIL watchdog");
    end
    if (errors != 0 && cyc - first_error_cycle >= ERROR_TAIL_CYCLES) begin
      $display("[tb_seq] stopped at cycle %0d, %0d cycles after the first error, with %0d errors",
               cyc, ERROR_TAIL_CYCLES, errors);
      $display("FAIL tb_seq");
      $fatal(1, "FAIL");
    end
  end

  // operand placement and staging region of a command whose shape is drawn
  function automatic jm_mm_desc_t place_command(jm_mm_desc_t mm);
    int spad_next = 0;
    int a_rows = mm.a_trans ? int'(mm.k) : int'(mm.m);
    int a_len = row_bytes(mm, mm.a_trans ? int'(mm.m) : int'(mm.k));
    int b_rows = mm.b_trans ? int'(mm.n) : int'(mm.k);
    int b_len = row_bytes(mm, mm.b_trans ? int'(mm.k) : int'(mm.n));
    int c_len = int'(mm.n) * out_bytes(mm.out.out_fmt);
    int stride;
    int one;
    mm.staging_base = SPAD_ADDR_W'(SPAD - SPAD / 8);
    mm.staging_bytes = (SPAD_ADDR_W + 1)'(($urandom_range(0, 1) == 0) ? SPAD / 8 :
        need(mm, TILE_MIN, 1));
    stride = mm.a_mem ? a_len + $urandom_range(0, 9) : line_round(a_len);
    one = (a_rows * stride + 63) / 64 * 64;
    mm.a_stride = 24'(stride);
    mm.a_batch_stride = 30'(one);
    if (mm.a_mem) mm.a_addr = 48'(MEM_BASE + $urandom_range(0, 4095));
    else begin
      mm.a_addr = 48'(spad_next);
      spad_next += one * int'(mm.batch);
    end
    stride = mm.b_mem ? b_len + $urandom_range(0, 9) : line_round(b_len);
    one = (b_rows * stride + 63) / 64 * 64;
    mm.b_stride = 24'(stride);
    mm.b_batch_stride = 30'(one);
    if (mm.b_mem) mm.b_addr = 48'(MEM_BASE + 64'h100_0000 + $urandom_range(0, 4095));
    else begin
      mm.b_addr = 48'(spad_next);
      spad_next += one * int'(mm.batch);
    end
    stride = mm.c_mem ? c_len + $urandom_range(0, 9) : line_round(c_len);
    one = (int'(mm.m) * stride + 63) / 64 * 64;
    mm.c_stride = 24'(stride);
    mm.c_batch_stride = 30'(one);
    if (mm.c_mem) mm.c_addr = 48'(MEM_BASE + 64'h200_0000 + $urandom_range(0, 4095));
    else mm.c_addr = 48'(spad_next);
    return mm;
  endfunction

  function automatic longint spad_bytes(jm_mm_desc_t mm);
    return longint'(mm.batch) * ((mm.a_mem ? 0 : longint'(mm.a_batch_stride)) +
        (mm.b_mem ? 0 : longint'(mm.b_batch_stride)) + (mm.c_mem ? 0 : longint'(mm.c_batch_stride)));
  endfunction

  function automatic jm_mm_desc_t set_format(jm_mm_desc_t mm, int kind);
    mm.a_fmt = (kind == 0) ? FMT_E4M3 : (kind == 3) ? FMT_E2M1 : FMT_INT8;
    mm.b_fmt = (kind == 0) ? FMT_E5M2 : (kind == 3) ? FMT_E2M1 : FMT_UINT8;
    mm.out.out_fmt = (kind == 0) ? OUT_FP32 : (kind == 1) ? OUT_INT8 : (kind == 3) ? OUT_BF16 :
        OUT_INT32;
    return mm;
  endfunction

  function automatic jm_mm_desc_t random_command(int index);
    jm_mm_desc_t mm = '0;
    mm.job.slot = 16'(index);
    mm.job.id = CMD_ID_W'(index);
    mm = set_format(mm, $urandom_range(0, 3));
    {mm.c_mem, mm.b_mem, mm.a_mem} = 3'($urandom_range(0, 7));
    mm.a_trans = $urandom_range(0, 3) == 0;
    mm.b_trans = $urandom_range(0, 3) == 0;
    mm.m = 17'($urandom_range(1, 3 * TILE_MIN + 5));
    mm.n = 17'($urandom_range(1, 2 * C + 3));
    mm.k = 17'($urandom_range(1, 6 * R + 7));
    mm.batch = 17'($urandom_range(1, 3));
    return place_command(mm);
  endfunction

  // Shorter last tiles on every path of A: in the scratchpad, streamed, resident, transposed in
  // the scratchpad and transposed streamed, in each input format. M spans several tiles and a
  // tile has 9 or 10 passes, so the last N tile halves its tiles from T towards the floor.
  function automatic jm_mm_desc_t ramp_command(int index, int path, int kind);
    jm_mm_desc_t mm = '0;
    mm.job.slot = 16'(index);
    mm.job.id = CMD_ID_W'(index);
    mm = set_format(mm, kind);
    mm.a_mem = (path != 0 && path != 3);
    mm.a_trans = (path >= 3);
    mm.b_mem = $urandom_range(0, 1);
    mm.c_mem = $urandom_range(0, 1);
    mm.b_trans = $urandom_range(0, 3) == 0;
    if (path == 2) {mm.c_mem, mm.b_mem} = 2'b11;
    mm.m = 17'(4 * TILE_MIN + $urandom_range(0, 2 * TILE_MIN));
    mm.n = 17'($urandom_range(C + 1, 2 * C + 3));
    mm.k = 17'(8 * k_pass(mm) + $urandom_range(1, k_pass(mm) + 7));
    mm.batch = 17'($urandom_range(1, 2));
    mm = place_command(mm);
    // one batch when the operands in the scratchpad would reach the staging region
    if (spad_bytes(mm) > SPAD / 2) begin
      mm.batch = 17'd1;
      mm = place_command(mm);
    end
    mm.staging_bytes = (SPAD_ADDR_W + 1)'((path == 2) ? SPAD / 2 : SPAD / 8);
    mm.staging_base = SPAD_ADDR_W'(SPAD - int'(mm.staging_bytes));
    while (path == 1 && resident_rows(mm) != 0) begin
      mm.k += 17'(R);
      mm = place_command(mm);
      mm.staging_bytes = (SPAD_ADDR_W + 1)'(SPAD / 8);
    end
    return mm;
  endfunction

  task automatic check_c(jm_mm_desc_t mm, int index);
    int ob = out_bytes(mm.out.out_fmt);
    for (int b = 0; b < int'(mm.batch); b++)
      for (int m = 0; m < int'(mm.m); m++)
        for (int n = 0; n < int'(mm.n); n++)
          for (int j = 0; j < ob; j++) begin
            longint addr = c_place(mm, b, m, n) + j;
            logic [7:0] got = mm.c_mem ? mem_byte(addr) : spad[int'(addr) % SPAD];
            if (got != c_pattern(index, b, m, n, j)) begin
              fail($sformatf("C b%0d m %0d n %0d byte %0d is %02x, expected %02x", b, m, n, j, got,
                             c_pattern(index, b, m, n, j)));
              return;
            end
          end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic abort_engine();
    @(posedge clk);
    cmd_eng_abort <= 1'b1;
    wait_cycles(2);
    while (!seq_cmd_idle) @(posedge clk);
    cmd_eng_abort <= 1'b0;
    @(posedge clk);
    exp_passes.delete();
    exp_tiles.delete();
  endtask

  // one command, ending in done, an injected error or an abort
  task automatic run_command(int index, int ending, jm_mm_desc_t mm);
    int start_done = done_count;
    int start_cycle = cyc;
    cur = mm;
    cmds[index] = mm;
    for (int i = 0; i < SPAD - SPAD / 8; i++) spad[i] = 8'($urandom);
    drained_rows.delete();
    expect_command(cur, index);
    requests = 0;
    error_at = -1;
    if (ending == 1 && (cur.a_mem || cur.b_mem || cur.c_mem)) error_at = $urandom_range(0, 3);
    if (ending == 3) begin
      error_at = 0;
      dma_wait = 60;
    end
    cmd_seq_mm <= cur;
    cmd_seq_mm_valid <= 1'b1;
    @(posedge clk);
    while (!cmd_seq_mm_ready) @(posedge clk);
    cmd_seq_mm_valid <= 1'b0;

    if (ending == 2) begin
      abort_commands++;
      wait_cycles($urandom_range(5, 400));
      abort_engine();
      if (done_count > start_done + 1) fail("more than one done before the abort");
      return;
    end

    while (done_count == start_done && cyc - start_cycle < 400000) @(posedge clk);
    if (done_count == start_done) begin
      fail($sformatf("command %0d never done", index));
      abort_engine();
      return;
    end
    if (error_at >= 0 && requests > error_at) begin
      error_commands++;
      if (!last_done.error || last_done.job.slot != 16'(index)) fail("error not reported");
      else if (last_done.cause != (error_desc.store ? CAUSE_WRITE_SLVERR : CAUSE_READ_DECERR) ||
               last_done.addr != error_desc.mem_addr)
        fail($sformatf("error reported with cause %0d address %h", last_done.cause,
                       last_done.addr));
      wait_cycles($urandom_range(0, 20));
      abort_engine();
      return;
    end
    if (last_done.error || last_done.job.slot != 16'(index))
      fail($sformatf("command %0d done with error %0d job %0d", index, last_done.error,
                     last_done.job.slot));
    wait_cycles(3);
    if (done_count != start_done + 1) fail("more than one done");
    while (!seq_cmd_idle) @(posedge clk);
    wait_cycles(6);
    check_releases(index);
    if (exp_passes.size() != 0 || exp_tiles.size() != 0)
      fail($sformatf("command %0d left %0d passes and %0d tiles", index, exp_passes.size(),
                     exp_tiles.size()));
    if (cur.c_mem && drained_rows.size() != 0)
      fail($sformatf("command %0d left %0d rows of C not stored", index, drained_rows.size()));
    check_c(cur, index);
    if (b_requests_expected(cur) >= 0) begin
      panel_commands++;
      if (!b_requests.exists(index) || b_requests[index] != b_requests_expected(cur))
        fail($sformatf("command %0d made %0d B panel requests, expected %0d", index,
                       b_requests.exists(index) ? b_requests[index] : 0,
                       b_requests_expected(cur)));
    end
    stored_tiles++;
  endtask

  // Two or three matmuls with every operand in memory, each handed over as soon as the
  // sequencer takes it. Kind 0 repeats one shape in one region, so the buffers coincide, kind 1
  // alternates between two regions that are apart, and kind 2 draws a new shape for each in
  // regions that overlap by half.
  int early_starts[3] = '{0, 0, 0};
  int burst_commands = 0;
  int burst_kind = -1;

  // staged commands started while buffers of an earlier one were still held
  always @(posedge clk)
    if (burst_kind >= 0 && u_seq.run_start && u_seq.staged && !u_seq.slots_free)
      early_starts[burst_kind]++;

  int overlapped = 0;

  task automatic run_burst(int first_index, int count, int kind);
    int start_done = done_count;
    int start_cycle = cyc;
    jm_mm_desc_t shape;
    drained_rows.delete();
    done_log.delete();
    requests = 0;
    error_at = -1;
    for (int i = 0; i < count; i++) begin
      jm_mm_desc_t mm;
      int index = first_index + i;
      if (i == 0 || kind == 2) begin
        shape = random_command(index);
        {shape.c_mem, shape.b_mem, shape.a_mem} = 3'b111;
        shape = place_command(shape);
        shape.staging_bytes = (SPAD_ADDR_W + 1)'(SPAD / 8);
      end
      mm = shape;
      mm.job.slot = 16'(index);
    mm.job.id = CMD_ID_W'(index);
      mm.a_addr += 48'(i * 64'h40_0000);
      mm.b_addr += 48'(i * 64'h40_0000);
      mm.c_addr += 48'(i * 64'h40_0000);
      mm.staging_base = SPAD_ADDR_W'(SPAD - SPAD / 8 - ((kind == 1) ? (i % 2) * SPAD / 8 :
                                                       (kind == 2) ? (i % 2) * SPAD / 16 : 0));
      cmds[index] = mm;
      expect_command(mm, index);
    end
    burst_kind = kind;
    for (int i = 0; i < count; i++) submit(cmds[first_index + i]);
    while (done_count < start_done + count && cyc - start_cycle < 400000) @(posedge clk);
    if (done_count != start_done + count) begin
      fail($sformatf("burst at command %0d: %0d of %0d done", first_index, done_count - start_done,
                     count));
      burst_kind = -1;
      abort_engine();
      return;
    end
    for (int i = 0; i < count; i++) begin
      if (done_log[i].error || int'(done_log[i].job.slot) != first_index + i)
        fail($sformatf("burst done %0d: job %0d error %0d", i, done_log[i].job.slot,
                       done_log[i].error));
      if (i > 0 && first_request[first_index + i] < done_cycle[first_index + i - 1])
        overlapped++;
    end
    while (!seq_cmd_idle) @(posedge clk);
    wait_cycles(6);
    for (int i = 0; i < count; i++) check_releases(first_index + i);
    burst_kind = -1;
    if (exp_passes.size() != 0 || exp_tiles.size() != 0)
      fail($sformatf("burst at command %0d left %0d passes and %0d tiles", first_index,
                     exp_passes.size(), exp_tiles.size()));
    if (drained_rows.size() != 0)
      fail($sformatf("burst at command %0d left %0d rows of C not stored", first_index,
                     drained_rows.size()));
    for (int i = 0; i < count; i++) check_c(cmds[first_index + i], first_index + i);
    burst_commands += count;
  endtask

  // INT8 matmul of size cubed with A and B in memory, C in the scratchpad as INT8 or in memory
  // as INT32 or INT8, at a region of staging_kib at the top of the scratchpad, or the same size
  // just below it
  typedef enum int {
    C_SPAD_INT8,
    C_MEM_INT32,
    C_MEM_INT8
  } rate_c_e;

  function automatic jm_mm_desc_t rate_command(int index, rate_c_e c_kind, int size,
                                               int staging_kib, bit lower);
    jm_mm_desc_t mm = '0;
    bit c_in_memory = (c_kind != C_SPAD_INT8);
    mm.job.slot = 16'(index);
    mm.job.id = CMD_ID_W'(index);
    mm.a_fmt = FMT_INT8;
    mm.b_fmt = FMT_INT8;
    mm.out.out_fmt = (c_kind == C_MEM_INT32) ? OUT_INT32 : OUT_INT8;
    mm.a_mem = 1'b1;
    mm.b_mem = 1'b1;
    mm.c_mem = c_in_memory;
    mm.m = 17'(size);
    mm.n = 17'(size);
    mm.k = 17'(size);
    mm.batch = 17'd1;
    mm.a_addr = 48'(MEM_BASE);
    mm.b_addr = 48'(MEM_BASE + 64'h100_0000);
    mm.c_addr = c_in_memory ? 48'(MEM_BASE + 64'h200_0000) : 48'd0;
    mm.a_stride = 24'(size);
    mm.b_stride = 24'(size);
    mm.c_stride = 24'(size * out_bytes(mm.out.out_fmt));
    mm.staging_bytes = (SPAD_ADDR_W + 1)'(staging_kib * 1024);
    mm.staging_base = SPAD_ADDR_W'(SPAD - (lower ? 2 : 1) * staging_kib * 1024);
    return mm;
  endfunction

  // count matmuls back to back, cycles from the first accept to the last done against the
  // array cycles, with every other one in the lower region when apart is set
  task automatic rate_run(rate_c_e c_kind, int size, int staging_kib, int count, bit apart);
    int start_cycle;
    int start_done = done_count;
    longint ideal = longint'(count) * size * size * size / (R * C);
    string c_text = (c_kind == C_SPAD_INT8) ? "in scratchpad" :
        (c_kind == C_MEM_INT32) ? "in memory" : "in memory as INT8";
    if (c_kind == C_SPAD_INT8 && size * size + staging_kib * 1024 > SPAD) begin
      $display("[tb_seq] rate C in scratchpad staging %0d KiB: not run, C does not fit below it",
               staging_kib);
      return;
    end
    for (int i = 0; i < count; i++) begin
      cmds[4096 + i] = rate_command(4096 + i, c_kind, size, staging_kib, apart && i % 2 == 1);
      expect_command(cmds[4096+i], 4096 + i);
    end
    start_cycle = cyc + 1;
    for (int i = 0; i < count; i++) begin
      cur = cmds[4096 + i];
      submit(cur);
    end
    while (done_count < start_done + count && cyc - start_cycle < 4000000) @(posedge clk);
    if (done_count < start_done + count)
      fail($sformatf("rate run: %0d of %0d done, %0d passes and %0d tiles left",
                     done_count - start_done, count, exp_passes.size(), exp_tiles.size()));
    if (count == 1)
      $display("[tb_seq] rate C %s staging %0d KiB: %0d cycles for %0d array cycles, %0.1f%%",
               c_text, staging_kib, cyc - start_cycle, ideal, 100.0 * ideal / (cyc - start_cycle));
    else
      $display("[tb_seq] rate %0d x %0d cubed back to back, C %s, staging %0d KiB%s: %0d cycles for %0d array cycles, %0.1f%%",
               count, size, c_text, staging_kib, apart ? " twice" : "", cyc - start_cycle, ideal,
               100.0 * ideal / (cyc - start_cycle));
    while (!seq_cmd_idle) @(posedge clk);
    exp_passes.delete();
    exp_tiles.delete();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cmd_seq_mm_valid = 1'b0;
    cmd_seq_mm = '0;
    cmd_eng_abort = 1'b0;
    feed_seq_row_launch = 1'b0;
    feed_seq_wt_loaded = 1'b0;
    vpu_seq_done_valid = 1'b0;
    vpu_seq_row_done = 1'b0;
    dma_seq_done_valid = 1'b0;
    dma_seq_done = '0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    if ($test$plusargs("rate")) begin
      perf = 1;
      void'($value$plusargs("latency=%d", latency));
      rate_run(C_SPAD_INT8, 512, SPAD / 4096, 1, 0);
      rate_run(C_SPAD_INT8, 512, SPAD / 2048, 1, 0);
      rate_run(C_MEM_INT32, 512, SPAD / 4096, 1, 0);
      rate_run(C_MEM_INT32, 512, SPAD / 2048, 1, 0);
      rate_run(C_MEM_INT32, 512, SPAD / 1024 - 1, 1, 0);
      rate_run(C_MEM_INT8, 512, SPAD / 1024 - 1, 1, 0);
      rate_run(C_MEM_INT32, 256, SPAD / 2048, 4, 0);
      rate_run(C_MEM_INT32, 256, SPAD / 4096, 4, 1);
      $display("[tb_seq] %0d errors", errors);
      if (errors != 0) $fatal(1, "FAIL");
      $finish;
    end
    for (int index = 0; index < COMMANDS; index++) begin
      int ending;
      ending = $urandom_range(0, 9);
      run_command(index, (ending < 7) ? 0 : (ending < 9) ? 1 : 2, random_command(index));
    end
    for (int path = 0; path < 5; path++) begin
      for (int kind = 0; kind < 4; kind++) begin
        int ramp_start = ramp_tiles;
        jm_mm_desc_t mm;
        mm = ramp_command(COMMANDS + 4 * path + kind, path, kind);
        run_command(COMMANDS + 4 * path + kind, 0, mm);
        if (ramp_tiles == ramp_start && tile_rows(mm) > ((kind == 3 && path >= 3) ? 2 : 1) * TILE_MIN)
          fail($sformatf("path %0d format %0d: no shorter last tile", path, kind));
        if ((path == 2) != (resident_rows(mm) != 0))
          fail($sformatf("path %0d format %0d: A resident is %0d", path, kind,
                         resident_rows(mm) != 0));
      end
    end
    for (int burst = 0; burst < 9; burst++)
      run_burst(COMMANDS + 20 + 3 * burst, $urandom_range(2, 3), burst % 3);

    // first read fails while the later requests of the command wait behind it
    for (int i = 0; i < 6; i++) begin
      jm_mm_desc_t mm;
      int index = COMMANDS + 50 + i;
      mm = random_command(index);
      {mm.c_mem, mm.b_mem, mm.a_mem} = {1'(i % 2), 2'b11};
      mm = place_command(mm);
      run_command(index, 3, mm);
    end
    if (queued_failures == 0) fail("no failing request had later requests of its command queued");
    if (early_starts[0] == 0 || early_starts[1] == 0)
      fail($sformatf("no early start with shared buffers (%0d) or apart regions (%0d)",
                     early_starts[0], early_starts[1]));
    $display("[tb_seq] %0d commands completed and checked, %0d ended by an error response (%0d with later requests queued), %0d aborted",
             stored_tiles, error_commands, queued_failures, abort_commands);
    $display("[tb_seq] %0d commands back to back, started with buffers held: %0d shared, %0d apart, %0d in overlapping regions, %0d reading before the one ahead was done",
             burst_commands, early_starts[0], early_starts[1], early_starts[2], overlapped);
    $display("[tb_seq] %0d commands released A and B with their scales before they went idle",
             released_commands);
    $display("[tb_seq] %0d planned with A resident, %0d with B in panels, %0d shorter tiles, %0d rows read, %0d errors",
             resident_commands, panel_commands, ramp_tiles, checked_rows, errors);
    if (errors != 0) begin
      $display("FAIL tb_seq");
      $fatal(1, "FAIL");
    end
    $display("PASS tb_seq");
    $finish;
  end

endmodule
