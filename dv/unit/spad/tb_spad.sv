module tb_spad
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n
);

  typedef jm_cfg#(BUILD) cfg;
  typedef cfg::spad_req_t spad_req_t;
  typedef cfg::spad_rsp_t spad_rsp_t;

  localparam int unsigned PORTS = SPAD_REQUESTERS;
  localparam int unsigned BANKS = jm_spad_banks(BUILD);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned SPAD_BYTES = jm_spad_bytes(BUILD);
  localparam int unsigned LINES = SPAD_BYTES / LINE_BYTES;
  localparam int unsigned BANK_LINES = LINES / BANKS;
  localparam int unsigned LINE_ADDR_W = $clog2(LINES);
  localparam int unsigned INDEX_W = LINE_ADDR_W - BANK_W;
  localparam int unsigned WAIT_LIMIT = 15;
  localparam int unsigned FEED_ACT_WAIT_LIMIT = 8;
  localparam int unsigned PHASE_CYCLES = 2500;
  localparam int unsigned PHASES = 48;
  localparam int unsigned RUN_CYCLES = PHASES * PHASE_CYCLES;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned RESET_PHASES = 6;
  localparam int unsigned QUIET_CYCLES = 2 * SPAD_RD_LAT;
  localparam int unsigned WATCHDOG_CYCLES =
      RUN_CYCLES + 2 * LINES + WIDEN_CYCLES + 32 * PINNED_READS + 4 * DRAIN_CYCLES;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned WIDEN_CYCLES = 2048;
  localparam int unsigned PINNED_READS = 8;
  localparam logic [PORTS-1:0] WRITE_PORTS = (PORTS'(1) << SPAD_DMA_WR) | (PORTS'(1) << SPAD_PP_WR);

  typedef enum int unsigned {
    MODE_HOT,
    MODE_SINGLE,
    MODE_SPREAD,
    MODE_RANDOM
  } mode_e;

  typedef enum int unsigned {
    STAGE_RANDOM,
    STAGE_FILL,
    STAGE_TOUCH,
    STAGE_QUIET,
    STAGE_READBACK,
    STAGE_WIDEN,
    STAGE_PINNED,
    STAGE_DRAIN
  } stage_e;

  typedef struct {
    int unsigned cycle;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0] mask;
  } write_t;

  typedef struct {
    int unsigned due;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    logic [LINE_BYTES-1:0] known;
  } expect_t;

  // dut, with its own reset so that it can be reset in mid-traffic
  logic spad_rst_n;
  logic local_rst_n_q;
  logic [PORTS-1:0] port_valid;
  logic [PORTS-1:0] req_valid;
  logic [PORTS-1:0] req_ready;
  spad_req_t [PORTS-1:0] req;
  logic [PORTS-1:0] rsp_valid;
  spad_rsp_t [PORTS-1:0] rsp;

  assign spad_rst_n = rst_n && local_rst_n_q;
  assign port_valid = spad_rst_n ? req_valid : '0;

  jm_spad #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                (clk),
      .rst_n              (spad_rst_n),
      .unit_spad_req_valid(port_valid),
      .spad_unit_req_ready(req_ready),
      .unit_spad_req      (req),
      .spad_unit_rsp_valid(rsp_valid),
      .spad_unit_rsp      (rsp)
  );

  // reference image, one byte per entry
  logic [7:0] ref_byte[SPAD_BYTES];
  logic ref_known[SPAD_BYTES];
  int unsigned written_cycle[LINES];
  logic line_written[LINES];

  expect_t expect_q[PORTS][$];
  write_t recent_write_q[$];
  int unsigned cycle;
  stage_e stage;
  int unsigned reset_cycle;
  int unsigned reset_left;
  logic first_cycle;
  int unsigned traffic_resets;
  int unsigned first_cycle_requests;
  int unsigned first_cycle_accepts;
  int unsigned fill_next[2];
  int unsigned touch_bank;
  int unsigned quiet_left;
  int unsigned readback_next;
  int unsigned finish_cycle;
  int unsigned errors;
  mode_e mode;
  int unsigned hot_bank[3];
  int unsigned hot_count;
  int unsigned spread_base;
  int unsigned duty[PORTS];
  int unsigned partial_percent;
  logic [PORTS-1:0] spread_request;
  int unsigned wait_count[PORTS];
  int unsigned max_wait[PORTS];
  longint unsigned read_count[PORTS];
  longint unsigned write_count[PORTS];
  longint unsigned partial_count[PORTS];
  longint unsigned checked_bytes[PORTS];
  longint unsigned urgent_accepts;
  longint unsigned close_reads[1:3];
  longint unsigned parallel_cycles;
  int unsigned partial_cycle;
  longint unsigned all_seven_cycles;
  int unsigned widen_left;
  int unsigned widen_write_next;
  logic [BANK_W-1:0] widen_write_bank;
  int unsigned widen_read_next;
  int unsigned widen_writes;
  int unsigned widen_write_refusals;
  int unsigned widen_reads;
  int unsigned widen_read_refusals;
  int unsigned widen_conflicts;
  int unsigned pinned_left;
  int unsigned pinned_read_wait;
  int unsigned pinned_reads;
  int unsigned pinned_write_refusals;

  function automatic int unsigned wait_limit(input int unsigned port);
    return (port == int'(SPAD_FEED_ACT)) ? FEED_ACT_WAIT_LIMIT : WAIT_LIMIT;
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(input logic [LINE_ADDR_W-1:0] line);
    logic [BANK_W-1:0] bank;
    bank = '0;
    for (int bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      bank[bit_index%BANK_W] ^= line[bit_index];
    end
    return bank;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] line_in_bank(input logic [BANK_W-1:0] bank,
                                                          input logic [INDEX_W-1:0] index);
    logic [LINE_ADDR_W-1:0] line;
    line = {index, BANK_W'(0)};
    line[BANK_W-1:0] = bank ^ bank_of(line);
    return line;
  endfunction

  function automatic logic [INDEX_W-1:0] pick_index();
    if ($urandom_range(99) < 80) begin
      return INDEX_W'($urandom_range(15));
    end
    return INDEX_W'($urandom);
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] pick_line(input int unsigned port);
    int unsigned choice;
    case (mode)
      MODE_HOT: begin
        choice = ($urandom_range(99) < 85) ? hot_bank[$urandom_range(hot_count-1)] :
            $urandom_range(BANKS - 1);
      end
      MODE_SINGLE: choice = hot_bank[0];
      MODE_SPREAD: choice = spread_base + port;
      default: choice = $urandom;
    endcase
    return line_in_bank(BANK_W'(choice % BANKS), pick_index());
  endfunction

  function automatic spad_req_t new_request(input int unsigned port);
    spad_req_t request;
    request.write = WRITE_PORTS[port];
    request.line  = pick_line(port);
    for (int chunk = 0; chunk < LINE_BITS / 32; chunk++) begin
      request.data[chunk*32+:32] = $urandom;
    end
    request.mask = '1;
    if (request.write && (mode != MODE_SPREAD) && ($urandom_range(99) < partial_percent)) begin
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        request.mask[byte_index] = $urandom_range(1) == 1;
      end
      if ($urandom_range(19) == 0) begin
        request.mask = '0;
      end
    end
    return request;
  endfunction

  function automatic spad_req_t line_request(input int unsigned port,
                                             input logic [LINE_ADDR_W-1:0] line);
    spad_req_t request;
    request = new_request(port);
    request.line = line;
    request.mask = '1;
    return request;
  endfunction

  task automatic new_phase(input int unsigned phase);
    int unsigned pattern;
    mode = mode_e'(phase % 4);
    if (phase % RESET_PHASES == RESET_PHASES / 2) begin
      reset_cycle = phase * PHASE_CYCLES + $urandom_range(PHASE_CYCLES / 10, PHASE_CYCLES * 9 / 10);
    end
    hot_count = $urandom_range(1, 3);
    for (int slot = 0; slot < 3; slot++) begin
      hot_bank[slot] = $urandom_range(BANKS - 1);
    end
    spread_base = $urandom_range(BANKS - 1);
    partial_percent = $urandom_range(20, 80);
    for (int port = 0; port < PORTS; port++) begin
      pattern = $urandom_range(4);
      case (pattern)
        0: duty[port] = 100;
        1: duty[port] = 90;
        2: duty[port] = 50;
        3: duty[port] = 20;
        default: duty[port] = $urandom_range(100);
      endcase
      if (mode == MODE_SINGLE || mode == MODE_SPREAD) begin
        duty[port] = 100;
      end
    end
    $display("phase %0d mode %s hot %0d/%0d/%0d x%0d", phase, mode.name(), hot_bank[0],
             hot_bank[1], hot_bank[2], hot_count);
  endtask

  task automatic report(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  // responses, due after exactly SPAD_RD_LAT cycles
  task automatic check_responses();
    for (int port = 0; port < PORTS; port++) begin
      if (WRITE_PORTS[port]) begin
        if (rsp_valid[port]) begin
          report($sformatf("response on write port %0d", port));
        end
      end else if (rsp_valid[port]) begin
        if (expect_q[port].size() == 0) begin
          report($sformatf("port %0d response without a read", port));
        end else begin
          expect_t expected;
          expected = expect_q[port].pop_front();
          if (expected.due != cycle) begin
            report($sformatf("port %0d response due at %0d", port, expected.due));
          end
          for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
            if (expected.known[byte_index]) begin
              checked_bytes[port]++;
              if (rsp[port].data[byte_index*8+:8] != expected.data[byte_index*8+:8]) begin
                report($sformatf(
                       "port %0d line %0h byte %0d read %02h expected %02h",
                       port,
                       expected.line,
                       byte_index,
                       rsp[port].data[byte_index*8+:8],
                       expected.data[byte_index*8+:8]
                       ));
              end
            end
          end
        end
      end else if (expect_q[port].size() != 0 && expect_q[port][0].due <= cycle) begin
        report($sformatf("port %0d response missing", port));
        void'(expect_q[port].pop_front());
      end
    end
  endtask

  // reads see the image before this cycle's writes
  task automatic take_accepts();
    while (recent_write_q.size() != 0 && cycle - recent_write_q[0].cycle >= SPAD_RD_LAT) begin
      void'(recent_write_q.pop_front());
    end
    for (int port = 0; port < PORTS; port++) begin
      if (req_valid[port] && req_ready[port] && !req[port].write) begin
        expect_t expected;
        int unsigned base;
        base = int'(req[port].line) * LINE_BYTES;
        expected.due = cycle + SPAD_RD_LAT;
        expected.line = req[port].line;
        for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
          expected.data[byte_index*8+:8] = ref_byte[base+byte_index];
          expected.known[byte_index] = ref_known[base+byte_index];
        end
        expect_q[port].push_back(expected);
        read_count[port]++;
        if (line_written[req[port].line] && cycle - written_cycle[req[port].line] <= 3) begin
          close_reads[cycle-written_cycle[req[port].line]]++;
        end
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (req_valid[port] && req_ready[port] && req[port].write) begin
        int unsigned base;
        base = int'(req[port].line) * LINE_BYTES;
        for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
          if (req[port].mask[byte_index]) begin
            ref_byte[base+byte_index]  = req[port].data[byte_index*8+:8];
            ref_known[base+byte_index] = 1'b1;
          end
        end
        recent_write_q.push_back('{cycle, req[port].line, req[port].mask});
        write_count[port]++;
        written_cycle[req[port].line] = cycle;
        line_written[req[port].line]  = 1'b1;
        if (!(&req[port].mask)) begin
          partial_count[port]++;
          partial_cycle = cycle;
        end
      end
    end
  endtask

  // waits and parallel acceptance, skipping the merge cycle of a partial write
  task automatic check_waits();
    logic all_spread;
    all_spread = (partial_cycle + 1 != cycle);
    for (int port = 0; port < PORTS; port++) begin
      if (req_valid[port] && !spread_request[port]) begin
        all_spread = 1'b0;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (req_valid[port] && !req_ready[port]) begin
        wait_count[port]++;
        if (wait_count[port] > wait_limit(port)) begin
          report($sformatf("port %0d waiting for %0d cycles", port, wait_count[port]));
        end
        if (all_spread && mode == MODE_SPREAD) begin
          report($sformatf("port %0d refused with every port on its own bank", port));
        end
      end else if (req_valid[port]) begin
        if (u_dut.port_urgent_s0[port]) begin
          urgent_accepts++;
        end
        if (wait_count[port] > max_wait[port]) begin
          max_wait[port] = wait_count[port];
        end
        wait_count[port] = 0;
      end
    end
    if (all_spread && mode == MODE_SPREAD && (req_valid & req_ready) == req_valid && req_valid != '0)
    begin
      parallel_cycles++;
      if (&req_valid) begin
        all_seven_cycles++;
      end
    end
  endtask

  // reset and first access
  task automatic start_reset();
    reset_left = $urandom_range(1, 4);
    for (int port = 0; port < PORTS; port++) begin
      expect_q[port].delete();
      wait_count[port] = 0;
    end

    // a reset discards the writes still in the bank pipeline, so their bytes become unknown
    foreach (recent_write_q[entry]) begin
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (recent_write_q[entry].mask[byte_index]) begin
          ref_known[int'(recent_write_q[entry].line)*LINE_BYTES+byte_index] = 1'b0;
        end
      end
    end
    recent_write_q.delete();
  endtask

  task automatic check_first_cycle();
    logic shared;
    for (int port = 0; port < PORTS; port++) begin
      if (req_valid[port]) begin
        shared = 1'b0;
        for (int other = 0; other < PORTS; other++) begin
          if (other != port && req_valid[other] && bank_of(
                  req[other].line
              ) == bank_of(
                  req[port].line
              )) begin
            shared = 1'b1;
          end
        end
        if (!shared) begin
          first_cycle_requests++;
          if (req_ready[port]) begin
            first_cycle_accepts++;
          end else begin
            report($sformatf(
                   "port %0d refused in the first cycle after reset on free bank %0d",
                   port,
                   bank_of(
                       req[port].line
                   )
                   ));
          end
        end
      end
    end
  endtask

  // every port on its own bank
  task automatic present_spread();
    int unsigned base;
    spad_req_t   request;
    base = $urandom_range(BANKS - 1);
    for (int port = 0; port < PORTS; port++) begin
      request = new_request(port);
      request.line = line_in_bank(BANK_W'((base + port) % BANKS), pick_index());
      req_valid[port] <= 1'b1;
      req[port] <= request;
      spread_request[port] <= 1'b0;
    end
  endtask

  task automatic readback_step(input logic force_new);
    for (int port = 0; port < PORTS; port++) begin
      if (WRITE_PORTS[port]) begin
        req_valid[port] <= 1'b0;
      end else if (force_new || !req_valid[port] || req_ready[port]) begin
        if (readback_next < LINES) begin
          req_valid[port] <= 1'b1;
          req[port] <= line_request(port, LINE_ADDR_W'(readback_next));
          readback_next++;
        end else begin
          req_valid[port] <= 1'b0;
        end
      end
    end
  endtask

  task automatic present_after_reset();
    first_cycle = 1'b1;
    if (stage == STAGE_READBACK) begin
      readback_step(1'b1);
    end else begin
      present_spread();
    end
  endtask

  task automatic random_step();
    for (int port = 0; port < PORTS; port++) begin
      if (!req_valid[port] || req_ready[port]) begin
        if (cycle + 1 < RUN_CYCLES && $urandom_range(99) < duty[port]) begin
          req_valid[port] <= 1'b1;
          req[port] <= new_request(port);
          spread_request[port] <= (mode == MODE_SPREAD);
        end else begin
          req_valid[port] <= 1'b0;
          req[port] <= new_request(port);
          spread_request[port] <= 1'b0;
        end
      end
    end

    if (cycle == reset_cycle) begin
      reset_cycle = '1;
      traffic_resets++;
      start_reset();
    end

    if (cycle == RUN_CYCLES + DRAIN_CYCLES) begin
      stage = STAGE_FILL;
      fill_next[0] = 0;
      fill_next[1] = LINES / 2;
    end
  endtask

  // full writes of every line on the two write ports
  task automatic fill_step();
    int unsigned port;
    logic done;
    done = 1'b1;
    for (int half = 0; half < 2; half++) begin
      port = (half == 0) ? int'(SPAD_DMA_WR) : int'(SPAD_PP_WR);
      if (!req_valid[port] || req_ready[port]) begin
        if (fill_next[half] < (half + 1) * LINES / 2) begin
          req_valid[port] <= 1'b1;
          req[port] <= line_request(port, LINE_ADDR_W'(fill_next[half]));
          fill_next[half]++;
          done = 1'b0;
        end else begin
          req_valid[port] <= 1'b0;
        end
      end else begin
        done = 1'b0;
      end
    end
    if (done) begin
      stage = STAGE_TOUCH;
      touch_bank = 0;
    end
  endtask

  // the last access of every bank is then a read of a line other than its last write
  task automatic touch_step();
    int unsigned port;
    port = int'(SPAD_DMA_RD);
    if (!req_valid[port] || req_ready[port]) begin
      if (touch_bank < BANKS) begin
        req_valid[port] <= 1'b1;
        req[port] <= line_request(port, line_in_bank(BANK_W'(touch_bank), '0));
        touch_bank++;
      end else begin
        req_valid[port] <= 1'b0;
        stage = STAGE_QUIET;
        quiet_left = QUIET_CYCLES;
      end
    end
  endtask

  task automatic quiet_step();
    int unsigned unknown;
    quiet_left--;
    if (quiet_left == 0) begin
      unknown = 0;
      for (int address = 0; address < SPAD_BYTES; address++) begin
        if (!ref_known[address]) begin
          unknown++;
        end
      end
      if (unknown != 0) begin
        report($sformatf("%0d bytes unknown before the reset without traffic", unknown));
      end
      stage = STAGE_READBACK;
      readback_next = 0;
      start_reset();
    end
  endtask

  task automatic finish_readback();
    logic done;
    done = readback_next == LINES;
    for (int port = 0; port < PORTS; port++) begin
      if (req_valid[port] && !req_ready[port]) begin
        done = 1'b0;
      end
    end
    if (done) begin
      start_widen();
    end else begin
      readback_step(1'b0);
    end
  endtask

  // Widening post-process: a full write every cycle, and a read every second cycle placed on
  // the bank of the write presented beside it. Write lines ascend from the middle of the
  // scratchpad and skip a line on the bank of the line before (never two in a row under this
  // hash), so the write leaves the read's bank in the next cycle.
  task automatic start_widen();
    stage = STAGE_WIDEN;
    widen_left = WIDEN_CYCLES;
    widen_write_next = LINES / 2;
    widen_write_bank = ~bank_of(LINE_ADDR_W'(LINES / 2));
    widen_read_next = 0;
    req_valid <= '0;
    widen_present();
  endtask

  task automatic widen_step();
    int unsigned write_port;
    int unsigned read_port;
    logic same_bank;
    write_port = int'(SPAD_PP_WR);
    read_port  = int'(SPAD_PP_RD);
    same_bank  = bank_of(req[write_port].line) == bank_of(req[read_port].line);

    if (req_valid[write_port]) begin
      if (req_ready[write_port]) begin
        widen_writes++;
      end else begin
        widen_write_refusals++;
      end
    end
    if (req_valid[read_port]) begin
      if (req_ready[read_port]) begin
        widen_reads++;
      end else begin
        widen_read_refusals++;
      end
    end
    if (req_valid[write_port] && req_valid[read_port] && same_bank) begin
      widen_conflicts++;
    end

    if (widen_left != 0) begin
      widen_present();
    end else if ((req_valid & ~req_ready) == '0) begin
      req_valid <= '0;
      start_pinned();
    end else begin
      req_valid <= req_valid & ~req_ready;
    end
  endtask

  task automatic widen_present();
    int unsigned write_port;
    int unsigned read_port;
    logic [LINE_ADDR_W-1:0] write_line;
    logic [INDEX_W-1:0] read_index;
    write_port = int'(SPAD_PP_WR);
    read_port  = int'(SPAD_PP_RD);
    widen_left--;

    if (!req_valid[write_port] || req_ready[write_port]) begin
      write_line = LINE_ADDR_W'(widen_write_next);
      if (bank_of(write_line) == widen_write_bank) begin
        write_line++;
      end
      widen_write_next = int'(write_line);
      widen_write_bank = bank_of(write_line);
      req_valid[write_port] <= 1'b1;
      req[write_port] <= line_request(write_port, write_line);
      widen_write_next++;
    end else begin
      write_line = req[write_port].line;
    end

    if (!req_valid[read_port] || req_ready[read_port]) begin
      if (widen_left % 2 == 1) begin
        req_valid[read_port] <= 1'b1;
        read_index = INDEX_W'(widen_read_next % (BANK_LINES / 2));
        req[read_port] <= line_request(read_port, line_in_bank(bank_of(write_line), read_index));
        widen_read_next++;
      end else begin
        req_valid[read_port] <= 1'b0;
      end
    end
  endtask

  // A read held on the bank of a stream of writes must win once it is urgent. The reads and
  // writes all stay on bank 1.
  task automatic start_pinned();
    stage = STAGE_PINNED;
    pinned_left = PINNED_READS;
    pinned_read_wait = 0;
  endtask

  task automatic pinned_step();
    int unsigned write_port;
    int unsigned read_port;
    logic [INDEX_W-1:0] write_index;
    write_port = int'(SPAD_PP_WR);
    read_port  = int'(SPAD_PP_RD);

    if (req_valid[write_port] && !req_ready[write_port]) begin
      pinned_write_refusals++;
    end
    if (req_valid[read_port]) begin
      if (req_ready[read_port]) begin
        pinned_reads++;
        if (pinned_read_wait != SPAD_WAIT_BOUND) begin
          report($sformatf(
                 "pinned read accepted after %0d refused cycles, expected %0d",
                 pinned_read_wait,
                 SPAD_WAIT_BOUND
                 ));
        end
        pinned_read_wait = 0;
        pinned_left--;
      end else begin
        pinned_read_wait++;
      end
    end

    if (pinned_left == 0) begin
      req_valid <= req_valid & ~req_ready;
      if ((req_valid & ~req_ready) == '0) begin
        stage = STAGE_DRAIN;
        finish_cycle = cycle + DRAIN_CYCLES;
      end
      return;
    end

    if (!req_valid[write_port] || req_ready[write_port]) begin
      req_valid[write_port] <= 1'b1;
      write_index = INDEX_W'(BANK_LINES / 2 + $urandom_range(BANK_LINES / 2 - 1));
      req[write_port] <= line_request(write_port, line_in_bank(BANK_W'(1), write_index));
    end
    if (!req_valid[read_port] || req_ready[read_port]) begin
      req_valid[read_port] <= 1'b1;
      req[read_port] <= line_request(read_port, line_in_bank(BANK_W'(1), INDEX_W'(pinned_left)));
    end
  endtask

  task automatic summary();
    $display("port  reads     writes    partial   bytes checked  worst wait");
    for (int port = 0; port < PORTS; port++) begin
      $display("%0d     %-9d %-9d %-9d %-14d %0d", port, read_count[port], write_count[port],
               partial_count[port], checked_bytes[port], max_wait[port]);
      if (expect_q[port].size() != 0) begin
        report($sformatf("port %0d has %0d responses outstanding", port, expect_q[port].size()));
      end
    end
    $display("cycles with every request accepted on separate banks: %0d (all seven: %0d)",
             parallel_cycles, all_seven_cycles);
    $display("requests accepted after aging to urgent: %0d", urgent_accepts);
    $display("reads of a line written 1, 2 and 3 cycles before: %0d %0d %0d", close_reads[1],
             close_reads[2], close_reads[3]);
    $display("worst wait limit %0d cycles, %0d for activations", WAIT_LIMIT, FEED_ACT_WAIT_LIMIT);
    $display("resets in traffic: %0d, first-cycle requests on free banks accepted: %0d of %0d",
             traffic_resets, first_cycle_accepts, first_cycle_requests);
    $display("lines read back after a reset without traffic: %0d of %0d", readback_next, LINES);
    $display("widening post-process: %0d conflicts, writes %0d refused %0d, reads %0d refused %0d",
             widen_conflicts, widen_writes, widen_write_refusals, widen_reads, widen_read_refusals);
    $display("reads pinned beside writes: %0d accepted, writes refused %0d", pinned_reads,
             pinned_write_refusals);
    if (widen_write_refusals != 0) begin
      report($sformatf(
             "post-processor write refused %0d times beside its own read", widen_write_refusals));
    end
    if (widen_conflicts < WIDEN_CYCLES / 2) begin
      report($sformatf("widening post-process met only %0d bank conflicts", widen_conflicts));
    end
    if (widen_writes != WIDEN_CYCLES || widen_reads != WIDEN_CYCLES / 2) begin
      report($sformatf(
             "widening post-process took %0d writes and %0d reads in %0d cycles",
             widen_writes,
             widen_reads,
             WIDEN_CYCLES
             ));
    end
    if (pinned_reads != PINNED_READS || pinned_write_refusals != PINNED_READS) begin
      report("pinned reads incomplete");
    end
    if (traffic_resets == 0 || first_cycle_requests == 0 || readback_next != LINES) begin
      report("reset sequences incomplete");
    end
  endtask

  initial begin
    for (int address = 0; address < SPAD_BYTES; address++) begin
      ref_known[address] = 1'b0;
    end
    for (int line = 0; line < LINES; line++) begin
      line_written[line] = 1'b0;
    end
    for (int distance = 1; distance <= 3; distance++) begin
      close_reads[distance] = 0;
    end
    errors = 0;
    local_rst_n_q = 1'b1;
    reset_left = 0;
    traffic_resets = 0;
    first_cycle_requests = 0;
    first_cycle_accepts = 0;
    readback_next = 0;
    partial_cycle = 0;
    urgent_accepts = 0;
    parallel_cycles = 0;
    all_seven_cycles = 0;
    widen_writes = 0;
    widen_write_refusals = 0;
    widen_reads = 0;
    widen_read_refusals = 0;
    widen_conflicts = 0;
    pinned_reads = 0;
    pinned_write_refusals = 0;
    for (int port = 0; port < PORTS; port++) begin
      wait_count[port] = 0;
      max_wait[port] = 0;
      read_count[port] = 0;
      write_count[port] = 0;
      partial_count[port] = 0;
      checked_bytes[port] = 0;
    end
  end

  // reset assertion and release on the falling edge, as the harness does
  always @(negedge clk) begin
    local_rst_n_q <= (reset_left == 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      stage = STAGE_RANDOM;
      reset_cycle = '1;
      reset_left = 0;
      new_phase(0);
      present_after_reset();
    end else if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) begin
        present_after_reset();
      end
      cycle <= cycle + 1;
    end else begin
      check_responses();
      if (first_cycle) begin
        check_first_cycle();
        first_cycle = 1'b0;
      end
      take_accepts();
      check_waits();

      if (stage == STAGE_RANDOM && cycle % PHASE_CYCLES == PHASE_CYCLES - 1 &&
          cycle + 1 < RUN_CYCLES) begin
        new_phase(int'((cycle + 1) / PHASE_CYCLES));
      end

      // next requests, a held request stays until accepted
      case (stage)
        STAGE_RANDOM: random_step();
        STAGE_FILL: fill_step();
        STAGE_TOUCH: touch_step();
        STAGE_QUIET: quiet_step();
        STAGE_READBACK: finish_readback();
        STAGE_WIDEN: widen_step();
        STAGE_PINNED: pinned_step();
        default: req_valid <= '0;
      endcase

      if (stage == STAGE_DRAIN && cycle == finish_cycle) begin
        summary();
        if (errors != 0) begin
          $display("FAIL: %0d errors", errors);
          $fatal(1, "spad unit test failed");
        end
        $display("PASS");
        $finish;
      end
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog expired at cycle %0d", cycle);
      end
      cycle <= cycle + 1;
    end
  end

endmodule
