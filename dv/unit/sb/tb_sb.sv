module tb_sb #(
    parameter int unsigned ENTRIES  = 8,
    parameter int unsigned RESERVED = 2,
    parameter int unsigned ID_W     = 3,
    parameter int unsigned REGION_W = 3,
    parameter int unsigned ADDR_W   = 8,
    parameter int unsigned MAX_LEN  = 48,
    parameter int unsigned CYCLES   = 200000
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned REGIONS = 1 << REGION_W;
  localparam int unsigned RELEASES = 2;
  localparam int unsigned MAX_RANGES = (REGIONS > 5) ? 5 : REGIONS - 1;
  localparam int unsigned WATCHDOG = 4000;
  localparam int unsigned SPACE = 1 << ADDR_W;

  typedef enum int {
    CMD_FREE,
    CMD_REG,
    CMD_WAIT,
    CMD_RUN,
    CMD_DONE
  } cmd_state_e;

  logic clk = 1'b0;
  // reset falls at time 0, so that the asynchronous flops see an edge before the first clock
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  logic cmd_sb_reg_valid;
  logic sb_cmd_reg_ready;
  logic [ID_W-1:0] cmd_sb_reg_id;
  logic [REGION_W-1:0] cmd_sb_reg_region;
  logic cmd_sb_reg_used;
  logic cmd_sb_reg_write;
  logic [ADDR_W-1:0] cmd_sb_reg_base;
  logic [ADDR_W:0] cmd_sb_reg_end;
  logic cmd_sb_reg_last;
  logic cmd_sb_oldest_valid;
  logic [ID_W-1:0] cmd_sb_oldest_id;
  logic [RELEASES-1:0] unit_sb_release_valid;
  logic [RELEASES-1:0][ID_W-1:0] unit_sb_release_id;
  logic [RELEASES-1:0] unit_sb_release_all;
  logic [RELEASES-1:0][REGION_W-1:0] unit_sb_release_region;
  logic cmd_sb_flush_valid;
  logic [IDS-1:0] cmd_sb_flush_ids;
  logic [IDS-1:0] sb_cmd_granted;
  logic sb_cmd_idle;

  jm_sb #(
      .ENTRIES (ENTRIES),
      .RESERVED(RESERVED),
      .ID_W    (ID_W),
      .REGION_W(REGION_W),
      .ADDR_W  (ADDR_W),
      .RELEASES(RELEASES)
  ) u_sb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_sb_reg_valid      (cmd_sb_reg_valid),
      .sb_cmd_reg_ready      (sb_cmd_reg_ready),
      .cmd_sb_reg_id         (cmd_sb_reg_id),
      .cmd_sb_reg_region     (cmd_sb_reg_region),
      .cmd_sb_reg_used       (cmd_sb_reg_used),
      .cmd_sb_reg_write      (cmd_sb_reg_write),
      .cmd_sb_reg_base       (cmd_sb_reg_base),
      .cmd_sb_reg_end        (cmd_sb_reg_end),
      .cmd_sb_reg_last       (cmd_sb_reg_last),
      .cmd_sb_oldest_valid   (cmd_sb_oldest_valid),
      .cmd_sb_oldest_id      (cmd_sb_oldest_id),
      .unit_sb_release_valid (unit_sb_release_valid),
      .unit_sb_release_id    (unit_sb_release_id),
      .unit_sb_release_all   (unit_sb_release_all),
      .unit_sb_release_region(unit_sb_release_region),
      .cmd_sb_flush_valid    (cmd_sb_flush_valid),
      .cmd_sb_flush_ids      (cmd_sb_flush_ids),
      .sb_cmd_granted        (sb_cmd_granted),
      .sb_cmd_idle           (sb_cmd_idle)
  );

  // reference of the ordering rules
  logic [IDS-1:0] ref_live;
  logic [IDS-1:0] ref_complete;
  logic [IDS-1:0] ref_raw;
  logic [IDS-1:0] ref_war;
  logic [IDS-1:0] ref_waw;
  logic [IDS-1:0] ref_eligible;
  logic [7:0] ref_used;

  jm_sb_shadow #(
      .ID_W    (ID_W),
      .REGION_W(REGION_W),
      .ADDR_W  (ADDR_W),
      .RELEASES(RELEASES)
  ) u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_take      (cmd_sb_reg_valid && sb_cmd_reg_ready),
      .reg_id        (cmd_sb_reg_id),
      .reg_region    (cmd_sb_reg_region),
      .reg_used      (cmd_sb_reg_used),
      .reg_write     (cmd_sb_reg_write),
      .reg_base      (cmd_sb_reg_base),
      .reg_end       (cmd_sb_reg_end),
      .reg_last      (cmd_sb_reg_last),
      .release_valid (unit_sb_release_valid),
      .release_id    (unit_sb_release_id),
      .release_all   (unit_sb_release_all),
      .release_region(unit_sb_release_region),
      .flush_valid   (cmd_sb_flush_valid),
      .flush_ids     (cmd_sb_flush_ids),
      .live          (ref_live),
      .complete      (ref_complete),
      .raw           (ref_raw),
      .war           (ref_war),
      .waw           (ref_waw),
      .eligible      (ref_eligible),
      .used_ranges   (ref_used)
  );

  always #5 clk = !clk;

  // command table of the testbench, indexed by id
  cmd_state_e state[IDS];
  int unsigned queue[IDS];
  int unsigned ranges[IDS];
  int unsigned regions_used[IDS];
  int unsigned run_left[IDS];
  logic write_of[IDS][REGIONS];
  int unsigned base_of[IDS][REGIONS];
  int unsigned end_of[IDS][REGIONS];
  logic held[IDS][REGIONS];

  int unsigned next_id;
  int unsigned oldest;
  int unsigned live_count;
  int unsigned reg_index;
  int unsigned reg_cmd;
  logic reg_busy;
  logic reg_late;
  logic fired_q;
  logic draining;
  int unsigned errors;
  int unsigned idle_cycles;

  // statistics
  int unsigned retired;
  int unsigned starts;
  int unsigned blocked_raw;
  int unsigned blocked_war;
  int unsigned blocked_waw;
  int unsigned stall_cycles;
  int unsigned flushes;
  int unsigned aborts;
  int unsigned late_ranges;
  int unsigned early_releases;
  int unsigned empty_commands;

  function automatic int unsigned pick(int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic int unsigned wrap(int unsigned id);
    return id % IDS;
  endfunction

  always @(posedge clk) begin
    fired_q <= cmd_sb_reg_valid && sb_cmd_reg_ready;
  end

  // drop every command from the given one to the youngest
  task automatic flush_from(int unsigned first);
    logic [IDS-1:0] mask;
    int unsigned id;
    mask = '0;
    id   = first;
    for (int n = 0; n < IDS && state[id] != CMD_FREE; n++) begin
      mask[id]  = 1'b1;
      state[id] = CMD_FREE;
      live_count--;
      id = wrap(id + 1);
    end
    cmd_sb_flush_valid = 1'b1;
    cmd_sb_flush_ids = mask;
    next_id = first;
    if (reg_busy && (reg_late ? mask[reg_cmd] : 1'b1)) begin
      reg_busy = 1'b0;
      cmd_sb_reg_valid = 1'b0;
    end
    if (live_count == 0) begin
      oldest = next_id;
    end
  endtask

  task automatic new_command();
    int unsigned id;
    int unsigned count;
    id = next_id;
    state[id] = CMD_REG;
    queue[id] = pick(2);
    for (int r = 0; r < REGIONS; r++) begin
      held[id][r] = 1'b0;
    end
    count = ($urandom_range(15, 0) == 0) ? 0 : $urandom_range(MAX_RANGES, 1);
    ranges[id] = count;
    regions_used[id] = count;
    for (int r = 0; r < count; r++) begin
      int unsigned length;
      length = $urandom_range(MAX_LEN, 1);
      base_of[id][r] = pick(SPACE - length + 1);
      end_of[id][r] = base_of[id][r] + length;
      write_of[id][r] = $urandom_range(2, 0) == 0;
    end
    if (count == 0) begin
      empty_commands++;
    end
    live_count++;
    next_id   = wrap(next_id + 1);
    reg_busy  = 1'b1;
    reg_late  = 1'b0;
    reg_cmd   = id;
    reg_index = 0;
  endtask

  // a sub-range of a held range of the oldest command, as a tile entry would be, at most as
  // many at a time as there are reserved entries
  task automatic late_range();
    int unsigned r;
    int unsigned region;
    int unsigned length;
    int unsigned late_held;
    late_held = 0;
    for (int i = ranges[oldest]; i < REGIONS; i++) begin
      if (held[oldest][i]) begin
        late_held++;
      end
    end
    r = pick(ranges[oldest]);
    region = regions_used[oldest];
    if (!held[oldest][r] || region >= REGIONS || late_held >= RESERVED) begin
      return;
    end
    length = end_of[oldest][r] - base_of[oldest][r];
    base_of[oldest][region] = base_of[oldest][r] + pick(length);
    end_of[oldest][region] = base_of[oldest][region] +
        $urandom_range(end_of[oldest][r] - base_of[oldest][region], 1);
    write_of[oldest][region] = write_of[oldest][r];
    regions_used[oldest] = region + 1;
    late_ranges++;
    reg_busy  = 1'b1;
    reg_late  = 1'b1;
    reg_cmd   = oldest;
    reg_index = region;
  endtask

  task automatic drive_beat();
    int unsigned id;
    id = reg_cmd;
    cmd_sb_reg_valid = 1'b1;
    cmd_sb_reg_id = ID_W'(id);
    if (!reg_late && ranges[id] == 0) begin
      cmd_sb_reg_region = '0;
      cmd_sb_reg_used = 1'b0;
      cmd_sb_reg_write = 1'b0;
      cmd_sb_reg_base = '0;
      cmd_sb_reg_end = '0;
      cmd_sb_reg_last = 1'b1;
    end else begin
      cmd_sb_reg_region = REGION_W'(reg_index);
      cmd_sb_reg_used = 1'b1;
      cmd_sb_reg_write = write_of[id][reg_index];
      cmd_sb_reg_base = ADDR_W'(base_of[id][reg_index]);
      cmd_sb_reg_end = (ADDR_W + 1)'(end_of[id][reg_index]);
      cmd_sb_reg_last = reg_late || (reg_index == ranges[id] - 1);
    end
  endtask

  task automatic step();
    logic [1:0] queue_head_seen;
    int unsigned id;

    cmd_sb_flush_valid = 1'b0;
    cmd_sb_flush_ids = '0;
    unit_sb_release_valid = '0;
    unit_sb_release_all = '0;

    // accepted beat
    if (fired_q && reg_busy) begin
      if (reg_late) begin
        held[reg_cmd][reg_index] = 1'b1;
        reg_busy = 1'b0;
      end else begin
        if (ranges[reg_cmd] != 0) begin
          held[reg_cmd][reg_index] = 1'b1;
        end
        if (ranges[reg_cmd] == 0 || reg_index == ranges[reg_cmd] - 1) begin
          state[reg_cmd] = CMD_WAIT;
          reg_busy = 1'b0;
        end else begin
          reg_index++;
        end
      end
      cmd_sb_reg_valid = 1'b0;
    end
    if (cmd_sb_reg_valid && !sb_cmd_reg_ready) begin
      stall_cycles++;
    end

    // grants must agree with the reference
    for (int i = 0; i < IDS; i++) begin
      if (sb_cmd_granted[i] && !ref_eligible[i]) begin
        $display("ERROR: cycle %0t command %0d granted against the reference", $time, i);
        errors++;
      end
    end

    // dispatch in ring order per queue
    queue_head_seen = '0;
    id = oldest;
    for (int n = 0; n < IDS; n++) begin
      if (state[id] == CMD_WAIT && !queue_head_seen[queue[id]]) begin
        queue_head_seen[queue[id]] = 1'b1;
        if (!sb_cmd_granted[id]) begin
          if (ref_raw[id] && ref_complete[id]) blocked_raw++;
          if (ref_war[id] && ref_complete[id]) blocked_war++;
          if (ref_waw[id] && ref_complete[id]) blocked_waw++;
        end else if (pick(3) != 0) begin
          if (!ref_eligible[id]) begin
            $display("ERROR: command %0d started under a hazard", id);
            errors++;
          end
          state[id] = CMD_RUN;
          run_left[id] = $urandom_range(40, 1);
          starts++;
        end
      end
      id = wrap(id + 1);
    end

    // running commands, early release of one region
    for (int i = 0; i < IDS; i++) begin
      if (state[i] == CMD_RUN) begin
        if (run_left[i] == 0) begin
          state[i] = CMD_DONE;
        end else begin
          run_left[i]--;
        end
        if (!unit_sb_release_valid[1] && pick(
                16
            ) == 0 && regions_used[i] != 0 && !(reg_busy && reg_cmd == i)) begin
          int unsigned r;
          r = pick(regions_used[i]);
          if (held[i][r]) begin
            held[i][r] = 1'b0;
            unit_sb_release_valid[1] = 1'b1;
            unit_sb_release_id[1] = ID_W'(i);
            unit_sb_release_region[1] = REGION_W'(r);
            early_releases++;
          end
        end
      end
    end

    // retirement in ring order
    if (live_count != 0 && state[oldest] == CMD_DONE && !(reg_busy && reg_cmd == oldest)) begin
      unit_sb_release_valid[0] = 1'b1;
      unit_sb_release_all[0] = 1'b1;
      unit_sb_release_id[0] = ID_W'(oldest);
      if (unit_sb_release_valid[1] && unit_sb_release_id[1] == ID_W'(oldest)) begin
        unit_sb_release_valid[1] = 1'b0;
      end
      state[oldest] = CMD_FREE;
      live_count--;
      oldest = wrap(oldest + 1);
      retired++;
      idle_cycles = 0;
    end

    // error of one command flushes the younger ones, abort flushes all
    if (live_count != 0 && pick(400) == 0) begin
      id = wrap(oldest + pick(live_count));
      if (state[id] != CMD_FREE && wrap(
              id + 1
          ) != next_id && !(unit_sb_release_valid[0] && unit_sb_release_id[0] == ID_W'(id))) begin
        flush_from(wrap(id + 1));
        flushes++;
      end
    end else if (live_count != 0 && pick(3000) == 0) begin
      flush_from(oldest);
      aborts++;
    end
    if (unit_sb_release_valid[1] && cmd_sb_flush_valid &&
        cmd_sb_flush_ids[unit_sb_release_id[1]]) begin
      unit_sb_release_valid[1] = 1'b0;
    end

    // next registration, never in a flush cycle
    if (!reg_busy && !cmd_sb_flush_valid && !draining) begin
      if (live_count != 0 && state[oldest] == CMD_RUN && pick(6) == 0) begin
        late_range();
      end else if (live_count < IDS && state[next_id] == CMD_FREE && pick(4) != 0) begin
        new_command();
      end
    end
    if (reg_busy) begin
      drive_beat();
    end

    cmd_sb_oldest_valid = live_count != 0;
    cmd_sb_oldest_id = ID_W'(oldest);

    idle_cycles++;
    if (live_count == 0) begin
      idle_cycles = 0;
    end
    if (idle_cycles > WATCHDOG) begin
      $display("ERROR: cycle %0t no command retired in %0d cycles", $time, WATCHDOG);
      errors++;
      idle_cycles = 0;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int i = 0; i < IDS; i++) begin
      state[i] = CMD_FREE;
    end
    next_id = 0;
    oldest = 0;
    live_count = 0;
    reg_busy = 1'b0;
    draining = 1'b0;
    errors = 0;
    idle_cycles = 0;
    cmd_sb_reg_valid = 1'b0;
    cmd_sb_reg_id = '0;
    cmd_sb_reg_region = '0;
    cmd_sb_reg_used = 1'b0;
    cmd_sb_reg_write = 1'b0;
    cmd_sb_reg_base = '0;
    cmd_sb_reg_end = '0;
    cmd_sb_reg_last = 1'b0;
    cmd_sb_oldest_valid = 1'b0;
    cmd_sb_oldest_id = '0;
    unit_sb_release_valid = '0;
    unit_sb_release_id = '0;
    unit_sb_release_all = '0;
    unit_sb_release_region = '0;
    cmd_sb_flush_valid = 1'b0;
    cmd_sb_flush_ids = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      step();
    end

    // every command retires, then the table is empty
    draining = 1'b1;
    for (int cycle = 0; cycle < 4 * WATCHDOG && (live_count != 0 || reg_busy); cycle++) begin
      @(negedge clk);
      step();
    end
    repeat (3) begin
      @(negedge clk);
      step();
    end
    if (live_count != 0 || !sb_cmd_idle || ref_live != '0 || ref_used != '0) begin
      $display("ERROR: not idle after the drain, %0d commands left", live_count);
      errors++;
    end

    $display("tb_sb: entries %0d reserved %0d ids %0d address bits %0d seed %0d", ENTRIES,
             RESERVED, IDS, ADDR_W, seed);
    $display("tb_sb: %0d retired, %0d started, %0d empty, %0d late ranges, %0d early releases",
             retired, starts, empty_commands, late_ranges, early_releases);
    $display("tb_sb: blocked cycles raw %0d war %0d waw %0d, decode stall cycles %0d", blocked_raw,
             blocked_war, blocked_waw, stall_cycles);
    $display("tb_sb: %0d error flushes, %0d aborts", flushes, aborts);
    if (retired == 0 || blocked_raw == 0 || blocked_war == 0 || blocked_waw == 0 ||
        stall_cycles == 0 || flushes == 0 || aborts == 0 || late_ranges == 0 ||
        early_releases == 0) begin
      $display("ERROR: a traffic class was never exercised");
      errors++;
    end
    if (errors != 0) begin
      $display("tb_sb: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_sb: PASSED");
    $finish;
  end

endmodule
