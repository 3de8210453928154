module tb_acc
  import jm_pkg::*;
#(
    parameter jm_build_e   BUILD = JM_BUILD_LARGE,
    parameter int unsigned SEED  = 1
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned SPAD_BYTES = jm_spad_bytes(BUILD);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned CHAIN_RAW = 2 * jm_array_dim(BUILD) / BLOCK_K;
  localparam int unsigned CHAIN = (CHAIN_RAW < 1) ? 1 : (CHAIN_RAW > BLOCKS_MAX) ? BLOCKS_MAX : CHAIN_RAW;
  localparam int unsigned MIN_SPACING = CHAIN * 5;
  localparam int unsigned HIST = 128;
  localparam int unsigned WATCHDOG = 3000000;

  typedef cfg::acc_upd_t acc_upd_t;
  typedef cfg::drain_row_t drain_row_t;
  typedef cfg::spad_req_t spad_req_t;
  typedef cfg::spad_rsp_t spad_rsp_t;

  import "DPI-C" function int unsigned jm_ref_fp32_add(
    input int unsigned a,
    input int unsigned b
  );

  typedef struct packed {
    logic valid;
    logic [COLS-1:0] col_valid;
    jm_tag_t tag;
    jm_acc_kind_e kind;
    jm_blocks_t [COLS-1:0] blocks;
  } event_t;

  typedef struct packed {
    logic [ACC_ROW_W-1:0] row;
    logic last;
    jm_acc_kind_e kind;
    logic [COLS-1:0][31:0] data;
    logic [COLS-1:0] checked;
  } row_expect_t;

  class drain_check;
    jm_drain_t desc;
    int unsigned tile;
    logic [7:0] bytes[int unsigned];
  endclass

  logic clk;
  // reset starts high, so that its assertion at time 0 is an edge for the asynchronous flops
  logic rst_n = 1'b1;
  logic cmd_eng_abort;
  acc_upd_t [COLS-1:0] colred_acc_upd;
  logic seq_acc_take_valid;
  logic seq_acc_take_half;
  logic [ACC_HALVES-1:0] acc_seq_owned;
  logic seq_acc_drain_valid;
  logic seq_acc_drain_ready;
  jm_drain_t seq_acc_drain;
  logic acc_seq_idle;
  logic acc_vpu_row_valid;
  logic acc_vpu_row_ready;
  drain_row_t acc_vpu_row;
  logic seq_vpu_drain_valid;
  logic seq_vpu_drain_ready;
  jm_drain_t seq_vpu_drain;
  logic vpu_seq_done_valid;
  logic vpu_seq_idle;
  logic vpu_spad_rd_valid;
  logic spad_vpu_rd_ready;
  spad_req_t vpu_spad_rd;
  logic spad_vpu_data_valid;
  spad_rsp_t spad_vpu_data;
  logic vpu_spad_wr_valid;
  logic spad_vpu_wr_ready;
  spad_req_t vpu_spad_wr;

  jm_acc #(
      .BUILD(BUILD)
  ) u_acc (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_eng_abort      (cmd_eng_abort),
      .colred_acc_upd     (colred_acc_upd),
      .seq_acc_take_valid (seq_acc_take_valid),
      .seq_acc_take_half  (seq_acc_take_half),
      .acc_seq_owned      (acc_seq_owned),
      .seq_acc_drain_valid(seq_acc_drain_valid),
      .seq_acc_drain_ready(seq_acc_drain_ready),
      .seq_acc_drain      (seq_acc_drain),
      .acc_seq_idle       (acc_seq_idle),
      .acc_vpu_row_valid  (acc_vpu_row_valid),
      .acc_vpu_row_ready  (acc_vpu_row_ready),
      .acc_vpu_row        (acc_vpu_row)
  );

  jm_vpu #(
      .BUILD(BUILD)
  ) u_vpu (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_eng_abort      (cmd_eng_abort),
      .seq_vpu_drain_valid(seq_vpu_drain_valid),
      .seq_vpu_drain_ready(seq_vpu_drain_ready),
      .seq_vpu_drain      (seq_vpu_drain),
      .vpu_seq_done_valid (vpu_seq_done_valid),
      .vpu_seq_idle       (vpu_seq_idle),
      .cmd_vpu_pp_valid   (1'b0),
      .cmd_vpu_pp_ready   (),
      .cmd_vpu_pp         ('0),
      .vpu_cmd_done_valid (),
      .vpu_cmd_done       (),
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

  // test state
  int unsigned cycle;
  int unsigned errors;
  int unsigned tiles;
  int unsigned rows_checked;
  int unsigned writes_seen;
  int unsigned drains_done;
  logic next_half;
  event_t hist[HIST];
  event_t plan_q[$];
  logic take_q[$];
  jm_drain_t acc_drain_q[$];
  jm_drain_t vpu_drain_q[$];
  row_expect_t row_expect_q[$];
  drain_check check_q[$];
  logic [31:0] model[ACC_HALVES][ACC_HALF_ROWS][COLS];
  logic [7:0] spad_mem[SPAD_BYTES];
  int unsigned drain_delay_max;
  int unsigned spad_ready_pct;
  logic trace;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // random operands
  function automatic logic [31:0] random_fp();
    int unsigned pick;
    logic [31:0] value;
    pick  = $urandom_range(0, 999);
    value = $urandom();
    if (pick < 3) begin
      return 32'h7FC0_0000;
    end else if (pick < 8) begin
      return {value[31], 8'hFF, 23'b0};
    end else if (pick < 60) begin
      return {value[31], 31'b0};
    end else if (pick < 120) begin
      return {value[31], 8'h00, value[22:0]};
    end else if (pick < 160) begin
      return {value[31], 8'h01, value[22:0]};
    end else if (pick < 180) begin
      return {value[31], 8'hFE, value[22:0]};
    end
    return {value[31], 8'(120 + $urandom_range(0, 14)), value[22:0]};
  endfunction

  function automatic logic [31:0] random_int();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 4) begin
      return 32'($urandom_range(0, 2000)) - 32'd1000;
    end else if (pick < 6) begin
      return 32'h7FFF_FF00 + 32'($urandom_range(0, 511));
    end else if (pick < 8) begin
      return 32'hFFFF_FF00 + 32'($urandom_range(0, 511));
    end
    return $urandom();
  endfunction

  // column skew, column n sees launch slot cycle - n
  initial begin
    for (int i = 0; i < HIST; i++) begin
      hist[i] = '0;
    end
  end

  always @(posedge clk) begin
    event_t launch;
    acc_upd_t [COLS-1:0] upd;
    cycle <= cycle + 1;
    launch = '0;
    if (rst_n && plan_q.size() != 0) begin
      launch = plan_q.pop_front();
    end
    hist[cycle%HIST] = launch;
    for (int col = 0; col < COLS; col++) begin
      event_t slot;
      slot = hist[(cycle+HIST-col)%HIST];
      upd[col] = '0;
      if (slot.valid && slot.col_valid[col]) begin
        upd[col].valid = 1'b1;
        upd[col].tag = slot.tag;
        upd[col].kind = slot.kind;
        upd[col].blocks = slot.blocks[col];
      end
    end
    colred_acc_upd <= upd;
  end

  function automatic logic launch_pending();
    for (int i = 0; i < HIST; i++) begin
      if (hist[i].valid) begin
        return 1'b1;
      end
    end
    return plan_q.size() != 0;
  endfunction

  // one tile: take, passes with padding, then its drain
  // a split tile of the small build updates only columns 0 to C/2-1
  task automatic run_tile(input jm_acc_kind_e kind, input int unsigned rows,
                          input int unsigned passes, input int unsigned spacing,
                          input int unsigned gap_pct, input bit split = 1'b0);
    logic half;
    jm_drain_t desc;
    drain_check check;
    int unsigned n_valid;
    int unsigned row_bytes;
    int unsigned stride;
    int unsigned span;

    half = next_half;
    next_half = !next_half;
    while (acc_seq_owned[half]) begin
      @(posedge clk);
    end
    take_q.push_back(half);
    while (!acc_seq_owned[half]) begin
      @(posedge clk);
    end

    for (int pass = 0; pass < int'(passes); pass++) begin
      for (int row = 0; row < int'(rows); row++) begin
        event_t launch;
        while ($urandom_range(
            0, 99
        ) < gap_pct) begin
          plan_q.push_back('0);
        end
        launch = '0;
        launch.valid = 1'b1;
        launch.tag.a_fmt = (kind == ACC_FP32) ? FMT_E4M3 : FMT_INT8;
        launch.tag.b_fmt = (kind == ACC_UINT32) ? FMT_UINT8 : launch.tag.a_fmt;
        if (kind == ACC_FP32 && !split && BUILD == JM_BUILD_SMALL) begin
          launch.tag.a_fmt = FMT_E2M1;
          launch.tag.b_fmt = FMT_E2M1;
        end else if (split) begin
          launch.tag.b_fmt = ($urandom_range(0, 1) == 0) ? FMT_E4M3 : FMT_E5M2;
        end
        launch.tag.half = half;
        launch.tag.row = ACC_ROW_W'(row);
        launch.tag.first = (pass == 0);
        launch.tag.last = (pass == int'(passes) - 1) && (row == int'(rows) - 1);
        launch.kind = kind;
        launch.col_valid = '1;
        for (int col = 0; col < COLS; col++) begin
          logic [31:0] value;
          logic [BLOCKS_MAX-1:0][31:0] sums;
          logic [2:0] count;
          if (split && col >= COLS / 2) begin
            launch.col_valid[col] = 1'b0;
            continue;
          end
          value = launch.tag.first ? 32'h0 : model[half][row][col];
          for (int k = 0; k < BLOCKS_MAX; k++) begin
            sums[k] = $urandom();
          end
          if (kind == ACC_FP32) begin
            count = 3'($urandom_range(1, CHAIN));
            for (int k = 0; k < int'(count); k++) begin
              sums[k] = random_fp();
              value   = jm_ref_fp32_add(value, sums[k]);
            end
          end else begin
            count   = 3'd1;
            sums[0] = random_int();
            value   = value + sums[0];
          end
          launch.blocks[col] = {sums, count};
          model[half][row][col] = value;
        end
        plan_q.push_back(launch);
      end
      for (int pad = int'(rows); pad < int'(spacing); pad++) begin
        plan_q.push_back('0);
      end
    end

    // expected rows and bytes
    for (int row = 0; row < int'(rows); row++) begin
      row_expect_t expect_row;
      expect_row.row  = ACC_ROW_W'(row);
      expect_row.last = (row == int'(rows) - 1);
      expect_row.kind = kind;
      for (int col = 0; col < COLS; col++) begin
        expect_row.data[col] = model[half][row][col];
        expect_row.checked[col] = !split || (col < COLS / 2);
      end
      row_expect_q.push_back(expect_row);
    end

    row_bytes = COLS * 4;
    case ($urandom_range(
        0, 3
    ))
      0: n_valid = COLS;
      1: n_valid = COLS + $urandom_range(1, 1000);
      default: n_valid = $urandom_range(1, COLS);
    endcase
    if (split) begin
      n_valid = $urandom_range(1, COLS / 2);
    end
    if ($urandom_range(0, 4) == 0) begin
      stride = LINE_BYTES * $urandom_range(1, row_bytes / LINE_BYTES);
    end else begin
      stride = row_bytes + LINE_BYTES * $urandom_range(0, 8);
    end
    span = (rows - 1) * stride + row_bytes;
    desc = '0;
    desc.half = half;
    desc.rows = 10'(rows);
    desc.n_valid = 17'(n_valid);
    desc.c_addr = SPAD_ADDR_W'(LINE_BYTES * $urandom_range(0, (SPAD_BYTES - span) / LINE_BYTES));
    desc.c_stride = 24'(stride);
    check = new();
    check.desc = desc;
    check.tile = tiles;
    for (int row = 0; row < int'(rows); row++) begin
      for (int col = 0; col < COLS && col < int'(n_valid); col++) begin
        for (int b = 0; b < 4; b++) begin
          int unsigned address;
          address = int'(desc.c_addr) + row * stride + col * 4 + b;
          check.bytes[address] = model[half][row][col][8*b+:8];
        end
      end
    end
    check_q.push_back(check);
    acc_drain_q.push_back(desc);
    vpu_drain_q.push_back(desc);
    tiles++;
  endtask

  // takes, one per cycle at most
  always @(posedge clk) begin
    if (rst_n && take_q.size() != 0) begin
      seq_acc_take_valid <= 1'b1;
      seq_acc_take_half  <= take_q.pop_front();
    end else begin
      seq_acc_take_valid <= 1'b0;
    end
  end

  // drain offers with random delay
  always @(posedge clk) begin
    if (!rst_n || cmd_eng_abort) begin
      seq_acc_drain_valid <= 1'b0;
    end else if (seq_acc_drain_valid && seq_acc_drain_ready) begin
      seq_acc_drain_valid <= 1'b0;
      void'(acc_drain_q.pop_front());
    end else if (!seq_acc_drain_valid && acc_drain_q.size() != 0 && $urandom_range(
            0, drain_delay_max
        ) == 0) begin
      seq_acc_drain_valid <= 1'b1;
      seq_acc_drain <= acc_drain_q[0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || cmd_eng_abort) begin
      seq_vpu_drain_valid <= 1'b0;
    end else if (seq_vpu_drain_valid && seq_vpu_drain_ready) begin
      seq_vpu_drain_valid <= 1'b0;
      void'(vpu_drain_q.pop_front());
    end else if (!seq_vpu_drain_valid && vpu_drain_q.size() != 0 && $urandom_range(
            0, drain_delay_max
        ) == 0) begin
      seq_vpu_drain_valid <= 1'b1;
      seq_vpu_drain <= vpu_drain_q[0];
    end
  end

  // scratchpad write port
  always @(posedge clk) begin
    spad_vpu_wr_ready <= ($urandom_range(0, 99) < spad_ready_pct);
  end

  assign spad_vpu_rd_ready = 1'b1;
  assign spad_vpu_data_valid = 1'b0;
  assign spad_vpu_data = '0;

  // row and byte checks
  always @(posedge clk) begin
    if (rst_n && !cmd_eng_abort) begin
      if (acc_vpu_row_valid && acc_vpu_row_ready) begin
        row_expect_t expect_row;
        if (row_expect_q.size() == 0) begin
          fail("drain row with none expected");
        end else begin
          expect_row = row_expect_q.pop_front();
          rows_checked++;
          if (acc_vpu_row.row != expect_row.row || acc_vpu_row.last != expect_row.last
              || acc_vpu_row.kind != expect_row.kind) begin
            fail($sformatf(
                 "row %0d last %0d kind %0d, expected row %0d last %0d kind %0d",
                 acc_vpu_row.row,
                 acc_vpu_row.last,
                 acc_vpu_row.kind,
                 expect_row.row,
                 expect_row.last,
                 expect_row.kind
                 ));
          end
          for (int col = 0; col < COLS; col++) begin
            if (expect_row.checked[col] && acc_vpu_row.data[col] !== expect_row.data[col]) begin
              fail($sformatf(
                   "row %0d col %0d kind %0d got %08x expected %08x",
                   expect_row.row,
                   col,
                   expect_row.kind,
                   acc_vpu_row.data[col],
                   expect_row.data[col]
                   ));
              break;
            end
          end
        end
      end

      // a done pulse can share its cycle with the first write of the next drain
      if (vpu_seq_done_valid) begin
        if (check_q.size() == 0) begin
          fail("done without a drain");
        end else begin
          drain_check check;
          check = check_q.pop_front();
          drains_done++;
          foreach (check.bytes[address]) begin
            if (spad_mem[address] !== check.bytes[address]) begin
              fail($sformatf(
                   "tile %0d byte %0x got %02x expected %02x",
                   check.tile,
                   address,
                   spad_mem[address],
                   check.bytes[address]
                   ));
              break;
            end
          end
        end
      end

      if (vpu_spad_wr_valid && spad_vpu_wr_ready) begin
        writes_seen++;
        if (!vpu_spad_wr.write || vpu_spad_wr.mask == '0) begin
          fail("scratchpad request without write or without bytes");
        end
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (vpu_spad_wr.mask[b]) begin
            int unsigned address;
            address = int'(vpu_spad_wr.line) * LINE_BYTES + b;
            if (check_q.size() == 0 || !check_q[0].bytes.exists(address)) begin
              fail($sformatf("byte %0x written outside the drain", address));
              break;
            end
            spad_mem[address] = vpu_spad_wr.data[8*b+:8];
          end
        end
      end
    end
  end

  task automatic wait_drained();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (!launch_pending() && acc_seq_idle && vpu_seq_idle && check_q.size() == 0
          && acc_drain_q.size() == 0 && vpu_drain_q.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic run_abort(input int unsigned rows, input int unsigned passes);
    int unsigned delay;
    run_tile(ACC_FP32, rows, passes, L_ACC, 0);
    delay = $urandom_range(1, rows * passes);
    repeat (delay) @(posedge clk);
    cmd_eng_abort <= 1'b1;
    plan_q.delete();
    @(posedge clk);
    acc_drain_q.delete();
    vpu_drain_q.delete();
    row_expect_q.delete();
    check_q.delete();
    while (!(acc_seq_idle && vpu_seq_idle && !launch_pending())) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    if (acc_seq_owned != '0) begin
      fail("a half is still owned after abort");
    end
    if (!acc_seq_idle || !vpu_seq_idle) begin
      fail("not idle after abort");
    end
    cmd_eng_abort <= 1'b0;
    next_half = 1'b0;
    @(posedge clk);
  endtask

  function automatic jm_acc_kind_e random_kind();
    case ($urandom_range(
        0, 2
    ))
      0: return ACC_INT32;
      1: return ACC_UINT32;
      default: return ACC_FP32;
    endcase
  endfunction

  function automatic int unsigned random_rows();
    case ($urandom_range(
        0, 5
    ))
      0: return 1;
      1: return $urandom_range(2, 8);
      2: return $urandom_range(9, 40);
      3: return $urandom_range(41, 130);
      4: return $urandom_range(1, 24);
      default: return ($urandom_range(0, 7) == 0) ? ACC_HALF_ROWS : $urandom_range(100, 300);
    endcase
  endfunction

  initial begin
    int unsigned seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    $display("tb_acc build %s seed %0d", BUILD == JM_BUILD_LARGE ? "large" : "small", seed);
    void'($urandom(seed));
    for (int i = 0; i < SPAD_BYTES; i++) begin
      spad_mem[i] = 8'($urandom());
    end
    cycle = 0;
    errors = 0;
    tiles = 0;
    rows_checked = 0;
    writes_seen = 0;
    drains_done = 0;
    next_half = 1'b0;
    drain_delay_max = 4;
    spad_ready_pct = 70;
    rst_n = 1'b0;
    cmd_eng_abort = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    $display("phase integer");
    for (int i = 0; i < 12; i++) begin
      run_tile(($urandom_range(0, 1) == 0) ? ACC_INT32 : ACC_UINT32, random_rows(), $urandom_range(
               1, 4), L_ACC, 10);
    end
    wait_drained();

    $display("phase fp32");
    for (int i = 0; i < 12; i++) begin
      run_tile(ACC_FP32, random_rows(), $urandom_range(1, 4), L_ACC, 10);
    end
    wait_drained();

    $display("phase single row tiles");
    for (int i = 0; i < 16; i++) begin
      run_tile(random_kind(), 1, $urandom_range(1, 3), L_ACC, 0);
    end
    wait_drained();

    $display("phase exact spacing");
    spad_ready_pct  = 30;
    drain_delay_max = 20;
    for (int i = 0; i < 10; i++) begin
      run_tile(random_kind(), ($urandom_range(0, 1) == 0) ? L_ACC : $urandom_range(1, L_ACC),
               $urandom_range(2, 4), L_ACC, 0);
    end
    wait_drained();

    $display("phase minimum spacing %0d", MIN_SPACING);
    spad_ready_pct  = 90;
    drain_delay_max = 2;
    for (int i = 0; i < 24; i++) begin
      run_tile(random_kind(), $urandom_range(1, MIN_SPACING), $urandom_range(2, 4),
               MIN_SPACING + $urandom_range(0, 3), 0);
    end
    wait_drained();

    $display("phase mixed");
    spad_ready_pct = 60;
    for (int i = 0; i < 20; i++) begin
      run_tile(random_kind(), random_rows(), $urandom_range(1, 4), L_ACC + $urandom_range(0, 3),
               $urandom_range(0, 20));
    end
    wait_drained();

    if (BUILD == JM_BUILD_SMALL) begin
      $display("phase split");
      spad_ready_pct = 70;
      for (int i = 0; i < 16; i++) begin
        bit split = ($urandom_range(0, 2) != 0);
        run_tile(split ? ACC_FP32 : random_kind(), random_rows(), $urandom_range(1, 4),
                 L_ACC + $urandom_range(0, 3), $urandom_range(0, 10), split);
      end
      wait_drained();
    end

    $display("phase abort");
    for (int i = 0; i < 6; i++) begin
      if (i % 2 == 1) begin
        run_tile(random_kind(), random_rows(), $urandom_range(1, 3), L_ACC, 5);
      end
      run_abort($urandom_range(1, 80), $urandom_range(1, 4));
      run_tile(random_kind(), random_rows(), $urandom_range(1, 3), L_ACC, 5);
      run_tile(random_kind(), random_rows(), $urandom_range(1, 3), L_ACC, 5);
      wait_drained();
    end

    $display("tb_acc tiles %0d rows %0d writes %0d drains %0d errors %0d", tiles, rows_checked,
             writes_seen, drains_done, errors);
    if (errors != 0) begin
      $fatal(1, "tb_acc FAILED");
    end
    $display("tb_acc PASSED");
    $finish;
  end

  // optional trace of the control ports
  always @(posedge clk) begin
    if (trace) begin
      $display("cycle %0d take %b/%b owned %b upd0 %b/%b drain %b/%b row %b/%b idle %b/%b abort %b",
               cycle, seq_acc_take_valid, seq_acc_take_half, acc_seq_owned, colred_acc_upd[0].valid,
               colred_acc_upd[0].tag.half, seq_acc_drain_valid, seq_acc_drain_ready,
               acc_vpu_row_valid, acc_vpu_row_ready, acc_seq_idle, vpu_seq_idle, cmd_eng_abort);
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_acc watchdog at cycle %0d", cycle);
    end
  end

endmodule
