module tb_array
  import jm_pkg::*;
  import tb_lane_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
);

  typedef jm_cfg#(BUILD) cfg;
  typedef cfg::act_elem_t act_elem_t;
  typedef cfg::row_tag_t row_tag_t;
  typedef cfg::wt_row_t wt_row_t;
  typedef cfg::b_scale_t b_scale_t;
  typedef cfg::psum_t psum_t;
  typedef cfg::acc_upd_t acc_upd_t;

  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned HALF = ROWS / 2;
  localparam int unsigned ARRAY_LAT = HALF + 1;
  localparam int unsigned COLRED_LAT = 7;
  localparam int unsigned LATENCY = ARRAY_LAT + COLRED_LAT;
  localparam bit LARGE = (BUILD == JM_BUILD_LARGE);
  localparam int unsigned HISTORY = 64;
  localparam int unsigned MODES = 3;

  typedef enum int {
    MODE_INT8,
    MODE_FP8,
    MODE_FP4
  } mode_e;

  logic clk = 1'b0;
  // reset falls at time 0, so that the asynchronous flops see an edge before the first clock
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  always #5 clk = ~clk;

  act_elem_t [ROWS-1:0] feed_array_act;
  row_tag_t feed_array_tag;
  wt_row_t feed_array_wt;
  b_scale_t feed_colred_bscale;
  psum_t [COLS-1:0] array_colred_psum;
  acc_upd_t [COLS-1:0] colred_acc_upd;

  jm_pe_array #(
      .BUILD(BUILD)
  ) u_pe_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .feed_array_act   (feed_array_act),
      .feed_array_tag   (feed_array_tag),
      .feed_array_wt    (feed_array_wt),
      .array_colred_psum(array_colred_psum)
  );

  jm_colred #(
      .BUILD(BUILD)
  ) u_colred (
      .clk               (clk),
      .rst_n             (rst_n),
      .array_colred_psum (array_colred_psum),
      .feed_colred_bscale(feed_colred_bscale),
      .colred_acc_upd    (colred_acc_upd)
  );

  function automatic int unsigned row_delay(int unsigned row);
    return (row < HALF) ? row : ROWS - 1 - row;
  endfunction

  // launched rows, indexed by launch cycle
  typedef struct {
    row_tag_t ctrl;
    logic [ROWS-1:0][7:0] data;
    logic [ROWS-1:0][7:0] split_data;
  } launch_t;

  launch_t history[HISTORY];

  // weight and scale banks as the rows launched now see them
  logic [7:0] model_wt[2][ROWS][COLS];
  jm_in_fmt_e model_fmt[2][ROWS];
  logic [7:0] model_scale[2][COLS][BLOCKS_MAX];

  typedef struct {
    longint unsigned cycle;
    acc_upd_t update;
  } expect_t;

  expect_t expected[COLS][$];

  int unsigned errors = 0;
  int unsigned checked_rows = 0;
  int unsigned mode_rows[MODES];
  int unsigned special_blocks = 0;
  int unsigned subnormal_blocks = 0;
  int unsigned tiles = 0;

  function automatic logic [7:0] random_code(jm_in_fmt_e fmt, int unsigned special_per_mille);
    int unsigned pick;
    logic sign;
    pick = $urandom_range(999);
    sign = 1'($urandom);
    if (fmt == FMT_E4M3 && pick < special_per_mille) return {sign, 7'h7F};
    if (fmt == FMT_E5M2 && pick < special_per_mille) return {sign, 5'h1F, 2'($urandom)};
    if (pick < 60) return 8'h00;
    if (fmt == FMT_E4M3 && pick < 160) return {sign, 4'h0, 3'($urandom)};
    if (fmt == FMT_E5M2 && pick < 160) return {sign, 5'h00, 2'($urandom)};
    if (fmt == FMT_E4M3 && (8'($urandom) & 8'h7F) == 8'h7F) return {sign, 7'h7E};
    return 8'($urandom);
  endfunction

  function automatic logic [7:0] random_scale();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 1) return 8'hFF;
    if (pick < 3) return 8'($urandom_range(254));
    if (pick < 5) return 8'($urandom_range(40)) + 8'd214;
    if (pick < 8) return 8'($urandom_range(40));
    return 8'd127 + 8'($urandom_range(16)) - 8'd8;
  endfunction

  function automatic mode_e fmt_mode(jm_in_fmt_e fmt);
    if (fmt == FMT_INT8 || fmt == FMT_UINT8) return MODE_INT8;
    if (fmt == FMT_E2M1) return MODE_FP4;
    return MODE_FP8;
  endfunction

  // expected updates of one launched row
  task automatic expect_row(launch_t row, longint unsigned launch_cycle);
    jm_in_fmt_e a_fmt;
    logic bank;
    mode_e mode;
    bit split;
    int blocks;
    int out_cols;
    a_fmt = row.ctrl.tag.a_fmt;
    bank = row.ctrl.bank;
    mode = fmt_mode(a_fmt);
    split = !LARGE && mode == MODE_FP8;
    out_cols = split ? COLS / 2 : COLS;
    mode_rows[mode]++;
    for (int col = 0; col < out_cols; col++) begin
      acc_upd_t update;
      update = '0;
      update.valid = 1'b1;
      update.tag = row.ctrl.tag;
      if (mode == MODE_INT8) begin
        logic [31:0] total;
        total = '0;
        for (int k = 0; k < ROWS; k++) begin
          element_t a;
          element_t b;
          a = decode(a_fmt, row.data[k]);
          b = decode(model_fmt[bank][k], model_wt[bank][k][col]);
          total += 32'((a.sign ^ b.sign) ? -(a.sig * b.sig) : a.sig * b.sig);
        end
        update.kind = (a_fmt == FMT_UINT8 && model_fmt[bank][0] == FMT_UINT8) ?
            ACC_UINT32 : ACC_INT32;
        update.blocks = {96'h0, total, 3'd1};
      end else begin
        logic signed [127:0] block_sum[BLOCKS_MAX];
        bit nan[BLOCKS_MAX];
        bit pinf[BLOCKS_MAX];
        bit ninf[BLOCKS_MAX];
        int rows_per_block;
        jm_in_fmt_e b_fmt;
        logic [BLOCKS_MAX-1:0][31:0] sums;
        sums = '0;
        b_fmt = model_fmt[bank][0];
        blocks = !LARGE ? 1 : (mode == MODE_FP4) ? 4 : 2;
        rows_per_block = ROWS / blocks;
        for (int block = 0; block < BLOCKS_MAX; block++) begin
          block_sum[block] = '0;
          nan[block] = 1'b0;
          pinf[block] = 1'b0;
          ninf[block] = 1'b0;
        end
        for (int k = 0; k < ROWS; k++) begin
          for (int part = 0; part < (split ? 2 : 1); part++) begin
            product_t product;
            int block;
            block = k / rows_per_block;
            product = model_product(
                a_fmt,
                part ? row.split_data[k] : row.data[k],
                model_fmt[bank][k],
                model_wt[bank][k][part?col+COLS/2 : col]
            );
            if (product.fp4) begin
              block_sum[block] += 128'(product.fp4_sum);
            end else begin
              block_sum[block] += 128'(product.value);
            end
            nan[block] |= product.nan;
            pinf[block] |= product.pinf;
            ninf[block] |= product.ninf;
          end
        end
        update.kind = ACC_FP32;
        for (int block = 0; block < blocks; block++) begin
          logic [7:0] scale_a;
          logic [7:0] scale_b;
          scale_a = row.ctrl.a_scale[block];
          scale_b = model_scale[bank][col][block];
          if (nan[block] || (pinf[block] && ninf[block]) || scale_a == 8'hFF ||
              scale_b == 8'hFF) begin
            sums[block] = 32'h7FC0_0000;
          end else if (pinf[block]) begin
            sums[block] = 32'h7F80_0000;
          end else if (ninf[block]) begin
            sums[block] = 32'hFF80_0000;
          end else begin
            sums[block] = round_fp32(
                block_sum[block], lsb_exponent(a_fmt, b_fmt) + int'(scale_a) + int'(scale_b) - 254);
          end
          if (sums[block][30:23] == 8'hFF) special_blocks++;
          if (sums[block][30:23] == 8'h00 && sums[block][22:0] != '0) subnormal_blocks++;
        end
        update.blocks = {sums, 3'(blocks)};
      end
      expected[col].push_back('{cycle: launch_cycle + LATENCY + col, update: update});
    end
  endtask

  function automatic int unsigned outstanding();
    int unsigned total;
    total = 0;
    for (int col = 0; col < COLS; col++) total += expected[col].size();
    return total;
  endfunction

  // compare the column outputs of this cycle
  task automatic check_outputs(longint unsigned cycle);
    for (int col = 0; col < COLS; col++) begin
      bit due;
      due = expected[col].size() != 0 && expected[col][0].cycle == cycle;
      if (due) begin
        if (colred_acc_upd[col] !== expected[col][0].update) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR cycle %0d column %0d update %h expected %h", cycle, col,
                     colred_acc_upd[col], expected[col][0].update);
          end
        end
        if (col == 0) checked_rows++;
        void'(expected[col].pop_front());
      end else if (colred_acc_upd[col].valid !== 1'b0) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR cycle %0d column %0d unexpected update %h", cycle, col,
                   colred_acc_upd[col]);
        end
      end
    end
  endtask

  initial begin
    #(10 * 1000000);
    $display("ERROR watchdog expired");
    $fatal(1);
  end

  initial begin
    int unsigned seed;
    int unsigned rows_target;
    bit fp_modes;
    longint unsigned cycle;
    int unsigned launched;
    // launcher
    logic run_bank;
    int unsigned run_left;
    jm_in_fmt_e run_a_fmt;
    jm_in_fmt_e run_b_fmt;
    int unsigned gap_left;
    bit last_valid_split;
    longint unsigned last_unsplit;
    longint unsigned bank_unsplit[2];
    longint unsigned plain_write[ROWS];
    bit split_load;
    // loader
    logic load_bank;
    int unsigned load_row;
    int unsigned load_order[$];
    bit load_active;
    bit scale_sent;
    jm_in_fmt_e load_a_fmt;
    jm_in_fmt_e load_b_fmt;
    bit next_ready;
    launch_t row;

    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    if (!$value$plusargs("rows=%d", rows_target)) rows_target = 400;
    fp_modes = !$test$plusargs("int8_only");
    $display("tb_array build %s seed %0d rows %0d", LARGE ? "large" : "small", seed, rows_target);

    feed_array_act = '0;
    feed_array_tag = '0;
    feed_array_wt = '0;
    feed_colred_bscale = '0;
    for (int index = 0; index < HISTORY; index++)
    history[index] = '{ctrl: '0, data: '0, split_data: '0};

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    cycle = 0;
    launched = 0;
    run_bank = 1'b1;
    run_left = 0;
    run_a_fmt = FMT_INT8;
    run_b_fmt = FMT_INT8;
    gap_left = 0;
    last_valid_split = 1'b0;
    last_unsplit = 0;
    bank_unsplit = '{0, 0};
    for (int index = 0; index < ROWS; index++) plain_write[index] = 0;
    load_bank = 1'b0;
    load_active = 1'b1;
    load_row = 0;
    scale_sent = 1'b0;
    next_ready = 1'b0;
    load_a_fmt = FMT_INT8;
    load_b_fmt = FMT_INT8;
    for (int index = 0; index < ROWS; index++) load_order.push_back(index);
    load_order.shuffle();

    while (launched < rows_target || run_left != 0 || cycle < 2 * LATENCY + COLS ||
           outstanding() != 0) begin
      check_outputs(cycle);

      // switch to the loaded bank once the current run is done
      if (run_left == 0 && next_ready && launched < rows_target) begin
        bit next_split;
        run_bank   = !run_bank;
        run_a_fmt  = load_a_fmt;
        run_b_fmt  = load_b_fmt;
        run_left   = $urandom_range(3 * ROWS, 1);
        next_split = !LARGE && fmt_mode(run_a_fmt) == MODE_FP8;
        // a split row must come at least nine launches after an unsplit one
        gap_left   = (next_split && cycle < last_unsplit + 9) ? 32'(last_unsplit + 9 - cycle) : 0;
        next_ready = 1'b0;
        tiles++;
        // the released bank is reloaded from this cycle on
        load_bank = !run_bank;
        load_active = 1'b1;
        load_row = 0;
        scale_sent = 1'b0;
        load_order.shuffle();
        case (fp_modes ? $urandom_range(
            MODES - 1
        ) : 0)
          0: begin
            load_a_fmt = $urandom_range(1) ? FMT_INT8 : FMT_UINT8;
            load_b_fmt = $urandom_range(1) ? FMT_INT8 : FMT_UINT8;
          end
          1: begin
            load_a_fmt = $urandom_range(1) ? FMT_E4M3 : FMT_E5M2;
            load_b_fmt = $urandom_range(1) ? FMT_E4M3 : FMT_E5M2;
          end
          default: begin
            load_a_fmt = FMT_E2M1;
            load_b_fmt = FMT_E2M1;
          end
        endcase
      end

      // launch
      row = '{ctrl: '0, data: '0, split_data: '0};
      if (run_left != 0 && gap_left == 0 && $urandom_range(7) != 0) begin
        row.ctrl.valid = 1'b1;
        row.ctrl.bank = run_bank;
        row.ctrl.tag.a_fmt = run_a_fmt;
        row.ctrl.tag.b_fmt = run_b_fmt;
        row.ctrl.tag.half = 1'($urandom);
        row.ctrl.tag.row = ACC_ROW_W'($urandom);
        row.ctrl.tag.first = 1'($urandom);
        row.ctrl.tag.last = (run_left == 1);
        for (int block = 0; block < BLOCKS_MAX; block++) row.ctrl.a_scale[block] = random_scale();
        for (int k = 0; k < ROWS; k++) begin
          row.data[k] = random_code(run_a_fmt, 2);
          row.split_data[k] = random_code(run_a_fmt, 2);
        end
        run_left--;
        launched++;
        if (!LARGE && fmt_mode(run_a_fmt) == MODE_FP8) begin
          last_valid_split = 1'b1;
        end else begin
          last_unsplit = cycle;
          bank_unsplit[run_bank] = cycle + 1;
        end
        expect_row(row, cycle);
      end else if (gap_left != 0) begin
        gap_left--;
      end
      history[int'(cycle%HISTORY)] = row;
      feed_array_tag = row.ctrl;

      for (int k = 0; k < ROWS; k++) begin
        launch_t source;
        source = history[int'((cycle+HISTORY-row_delay(k))%HISTORY)];
        feed_array_act[k].valid = source.ctrl.valid;
        feed_array_act[k].bank = source.ctrl.bank;
        feed_array_act[k].a_fmt = source.ctrl.tag.a_fmt;
        feed_array_act[k].b_fmt = source.ctrl.tag.b_fmt;
        feed_array_act[k].data = source.data[k];
        feed_array_act[k].split_data = source.split_data[k];
      end

      // load one weight row of the idle bank, with random gaps
      feed_array_wt = '0;
      feed_colred_bscale = '0;
      // small build FP8 weights must not overtake unsplit rows or earlier writes of their row
      split_load = !LARGE && fmt_mode(load_b_fmt) == MODE_FP8;
      if (load_active && $urandom_range(
              9
          ) != 0 && !(split_load && (cycle + 1 < bank_unsplit[load_bank] + 8 ||
                                     (plain_write[load_order[load_row]] != 0 &&
                                      plain_write[load_order[load_row]] == cycle + 1 - 8)))) begin
        feed_array_wt.valid = 1'b1;
        feed_array_wt.bank  = load_bank;
        feed_array_wt.row   = cfg::ROW_IDX_W'(load_order[load_row]);
        feed_array_wt.b_fmt = load_b_fmt;
        for (int col = 0; col < COLS; col++) feed_array_wt.data[col] = random_code(load_b_fmt, 2);
        if (!scale_sent) begin
          feed_colred_bscale.valid = 1'b1;
          feed_colred_bscale.bank  = load_bank;
          for (int col = 0; col < COLS; col++) begin
            for (int block = 0; block < BLOCKS_MAX; block++) begin
              feed_colred_bscale.scale[col][block] = random_scale();
            end
          end
          scale_sent = 1'b1;
        end
        if (!split_load) plain_write[load_order[load_row]] = cycle + 1;
        load_row++;
        if (load_row == ROWS) begin
          load_active = 1'b0;
          next_ready  = 1'b1;
        end
      end

      @(posedge clk);
      #1;

      // writes of this cycle reach rows launched from the next cycle on
      if (feed_array_wt.valid) begin
        for (int col = 0; col < COLS; col++) begin
          model_wt[feed_array_wt.bank][feed_array_wt.row][col] = feed_array_wt.data[col];
        end
        model_fmt[feed_array_wt.bank][feed_array_wt.row] = feed_array_wt.b_fmt;
      end
      if (feed_colred_bscale.valid) begin
        for (int col = 0; col < COLS; col++) begin
          for (int block = 0; block < BLOCKS_MAX; block++) begin
            model_scale[feed_colred_bscale.bank][col][block] = feed_colred_bscale.scale[col][block];
          end
        end
      end
      cycle++;
    end

    $display("  tiles %0d, rows int8 %0d fp8 %0d fp4 %0d", tiles, mode_rows[MODE_INT8],
             mode_rows[MODE_FP8], mode_rows[MODE_FP4]);
    $display("  blocks with infinity or NaN %0d, subnormal %0d", special_blocks, subnormal_blocks);
    if (errors == 0) begin
      $display("PASS tb_array %0d rows checked in %0d cycles", checked_rows, cycle);
    end else begin
      $display("FAIL tb_array %0d errors, %0d rows checked", errors, checked_rows);
    end
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule
