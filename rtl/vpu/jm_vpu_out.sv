module jm_vpu_out
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE,
    parameter int unsigned LANES = 16,
    parameter int unsigned LINE_BYTES = 64,
    parameter int unsigned LINE_ADDR_W = 14,
    parameter int unsigned SLOT_BITS = 2,
    parameter int unsigned BEAT_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic                         beat_valid,
    input logic [      LANES-1:0]       beat_lane_valid,
    input logic [            1:0]       beat_size_log,
    input logic [LINE_ADDR_W-1:0]       beat_line,
    input logic [  SLOT_BITS-1:0]       beat_slot,
    input logic                         beat_flush,
    input logic                         beat_row_last,
    input logic                         beat_last,
    input logic                         beat_pp,
    input logic [      LANES-1:0][31:0] beat_codes,

    output logic [$clog2(BEAT_DEPTH+4)-1:0] beat_count,

    input logic                   red_start,
    input logic [SPAD_ADDR_W-1:0] red_start_addr,
    input logic [           16:0] red_start_rows,
    input logic                   red_valid,
    input logic [           31:0] red_value,

    input logic pp_busy,
    input logic pp_reduce,

    input logic                              rd_valid,
    input logic [jm_cfg#(BUILD)::BANK_W-1:0] rd_bank,
    input logic                              wr_may_defer,

    output logic                    wr_valid,
    input  logic                    wr_ready,
    output logic                    wr_req_write,
    output logic [ LINE_ADDR_W-1:0] wr_req_line,
    output logic [  LINE_BYTES-1:0] wr_req_mask,
    output logic [LINE_BYTES*8-1:0] wr_req_data,

    output logic drain_done,
    output logic drain_row_done,
    output logic pp_done_valid,
    output logic busy
);

  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned WORDS = LINE_BYTES / 4;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned CODES_W = LANES * 32;
  localparam int unsigned BEAT_W = CODES_W + 64;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned BANK_W = jm_cfg#(BUILD)::BANK_W;
  localparam int unsigned DEFER_LIMIT = 6;

  typedef struct packed {
    logic [LANES-1:0] lane_valid;
    logic [1:0] size_log;
    logic [LINE_ADDR_W-1:0] line;
    logic [SLOT_BITS-1:0] slot;
    logic flush;
    logic row_last;
    logic last;
    logic pp;
  } beat_tag_t;

  typedef struct packed {
    logic write;
    logic row_last;
    logic last;
    logic pp;
    logic red;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_BYTES-1:0][7:0] data;
  } out_entry_t;

  // beats wait here for the write port, the credit covers every beat in flight
  beat_tag_t tag_push;
  beat_tag_t tag_head;
  logic beat_push;
  logic beat_head_valid;
  logic beat_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_W-1:0] beat_head;
  logic beat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_push = beat_valid;
  assign tag_push.lane_valid = beat_lane_valid;
  assign tag_push.size_log = beat_size_log;
  assign tag_push.line = beat_line;
  assign tag_push.slot = beat_slot;
  assign tag_push.flush = beat_flush;
  assign tag_push.row_last = beat_row_last;
  assign tag_push.last = beat_last;
  assign tag_push.pp = beat_pp;

  jm_vpu_ram_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (beat_push && !abort),
      .in_ready (beat_in_ready),
      .in_data  ({64'(tag_push), beat_codes}),
      .out_valid(beat_head_valid),
      .out_ready(beat_pop),
      .out_data (beat_head),
      .count    (beat_count)
  );

  assign tag_head = beat_tag_t'(beat_head[CODES_W+:$bits(beat_tag_t)]);

  // line assembly
  logic [LINE_BYTES-1:0][7:0] line_data_q;
  logic [LINE_BYTES-1:0] line_mask_q;
  logic [LINE_BYTES-1:0][7:0] beat_bytes;
  logic [LINE_BYTES-1:0] beat_mask;
  out_entry_t line_entry;
  logic line_push;
  logic out_in_ready;

  always_comb begin
    logic [LANES-1:0][31:0] codes;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LANES*4-1:0][7:0] packed_bytes;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LANES*4-1:0] packed_mask;
    int unsigned offset;

    codes = beat_head[CODES_W-1:0];
    packed_bytes = '0;
    packed_mask = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      case (tag_head.size_log)
        2'd2: begin
          packed_bytes[lane*4+:4] = codes[lane];
          packed_mask[lane*4+:4]  = {4{tag_head.lane_valid[lane]}};
        end
        2'd1: begin
          packed_bytes[lane*2+:2] = codes[lane][15:0];
          packed_mask[lane*2+:2]  = {2{tag_head.lane_valid[lane]}};
        end
        default: begin
          packed_bytes[lane] = codes[lane][7:0];
          packed_mask[lane]  = tag_head.lane_valid[lane];
        end
      endcase
    end
    offset = 32'(tag_head.slot) << (LANE_SHIFT + 32'(tag_head.size_log));
    beat_bytes = (LINE_BYTES * 8)'(packed_bytes) << (8 * offset);
    beat_mask = LINE_BYTES'(packed_mask) << offset;

    line_entry.write = ((line_mask_q | beat_mask) != '0);
    line_entry.row_last = tag_head.row_last;
    line_entry.last = tag_head.last;
    line_entry.pp = tag_head.pp;
    line_entry.red = 1'b0;
    line_entry.line = tag_head.line;
    line_entry.mask = line_mask_q | beat_mask;
    for (int i = 0; i < LINE_BYTES; i++) begin
      line_entry.data[i] = beat_mask[i] ? beat_bytes[i] : line_data_q[i];
    end
  end

  assign line_push = beat_head_valid && tag_head.flush;
  assign beat_pop  = beat_head_valid && (!tag_head.flush || out_in_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_mask_q <= '0;
    end else if (abort) begin
      line_mask_q <= '0;
    end else if (beat_pop) begin
      line_mask_q <= tag_head.flush ? '0 : line_entry.mask;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_pop && !tag_head.flush) begin
      line_data_q <= line_entry.data;
    end
  end

  // reduction results, one word per row at red_addr + 4 row
  logic [LINE_BYTES-1:0][7:0] red_data_q;
  logic [LINE_BYTES-1:0] red_mask_q;
  logic [SPAD_ADDR_W-1:0] red_addr_q;
  logic [16:0] red_left_q;
  logic [LINE_BYTES-1:0] red_mask;
  logic red_flush;
  out_entry_t red_entry;
  logic red_head_valid;
  logic red_pop;
  out_entry_t red_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // the queue is not credited, its overflow is asserted in the checker
  logic red_in_ready;
  logic [$clog2(OUT_DEPTH+3)-1:0] red_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign red_mask = LINE_BYTES'(4'hF) << {red_addr_q[LINE_OFS_W-1:2], 2'b00};
  assign red_flush = red_valid && ((red_addr_q[LINE_OFS_W-1:2] == WORD_W'(WORDS - 1)) ||
      (red_left_q == 17'd1));

  always_comb begin
    red_entry.write = 1'b1;
    red_entry.row_last = 1'b0;
    red_entry.last = (red_left_q == 17'd1);
    red_entry.pp = 1'b1;
    red_entry.red = 1'b1;
    red_entry.line = LINE_ADDR_W'(red_addr_q >> LINE_OFS_W);
    red_entry.mask = red_mask_q | red_mask;
    for (int i = 0; i < LINE_BYTES; i++) begin
      red_entry.data[i] = red_mask[i] ? red_value[8*(i%4)+:8] : red_data_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_mask_q <= '0;
      red_addr_q <= '0;
      red_left_q <= '0;
    end else if (abort) begin
      red_mask_q <= '0;
      red_left_q <= '0;
    end else if (red_start) begin
      red_mask_q <= '0;
      red_addr_q <= red_start_addr;
      red_left_q <= red_start_rows;
    end else if (red_valid) begin
      red_mask_q <= red_flush ? '0 : red_entry.mask;
      red_addr_q <= red_addr_q + SPAD_ADDR_W'(4);
      red_left_q <= red_left_q - 17'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (red_valid && !red_flush) begin
      red_data_q <= red_entry.data;
    end
  end

  jm_fifo #(
      .T    (out_entry_t),
      .DEPTH(OUT_DEPTH + 2)
  ) u_red_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (red_flush && !abort),
      .in_ready (red_in_ready),
      .in_data  (red_entry),
      .out_valid(red_head_valid),
      .out_ready(red_pop),
      .out_data (red_head),
      .count    (red_count)
  );

  // line writes, reduction lines first
  out_entry_t out_head;
  logic out_valid;
  logic out_pop;
  out_entry_t write_entry;
  logic write_valid;
  logic write_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jm_fifo #(
      .T    (out_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (line_push && !abort),
      .in_ready (out_in_ready),
      .in_data  (line_entry),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      .count    (out_count)
  );

  assign write_entry = red_head_valid ? red_head : out_head;
  assign write_valid = red_head_valid || out_valid;
  assign red_pop = red_head_valid && write_take;
  assign out_pop = !red_head_valid && out_valid && write_take;

  // write stage, the older line in slot a and the line after it in slot b
  out_entry_t stage_a_q;
  out_entry_t stage_b_q;
  logic stage_a_valid_q;
  logic stage_b_valid_q;
  logic [BANK_W-1:0] stage_a_bank_q;
  logic [BANK_W-1:0] stage_b_bank_q;
  logic stage_a_fresh_q;
  logic stage_b_shown_q;
  logic wr_slack_q;
  logic stage_a_write;
  logic wr_meet;
  logic wr_swap_ok;
  logic wr_show_b;
  logic wr_defer;
  logic stage_a_leave;
  logic stage_b_leave;
  logic stage_a_stays;
  logic stage_b_stays;
  logic done_red;
  logic done_pp;
  logic done_last;
  logic done_row_last;
  logic write_done;

  // A post-process line that meets the read on its bank in its first cycle in slot a lets
  // the line in slot b go first, or is shown one cycle late when slot b cannot go. Both
  // keep the read going at one line per cycle. A late line leaves one more line in the
  // stage, so later meetings can swap at no cost. A line is passed over at most once, and
  // the last line of a command and reduction lines are never moved ahead.
  assign stage_a_write = stage_a_valid_q && stage_a_q.write;
  assign wr_meet = stage_a_write && stage_a_fresh_q && !stage_b_shown_q && stage_a_q.pp &&
      !stage_a_q.red && wr_may_defer && !abort && rd_valid && (rd_bank == stage_a_bank_q);
  assign wr_swap_ok = stage_b_valid_q && stage_b_q.write && stage_b_q.pp && !stage_b_q.red &&
      !stage_b_q.last && (rd_bank != stage_b_bank_q);
  assign wr_show_b = stage_b_shown_q || (wr_meet && wr_swap_ok);
  assign wr_defer = wr_meet && !wr_swap_ok && wr_slack_q;

  assign wr_valid = wr_show_b || (stage_a_write && !wr_defer);
  assign wr_req_write = 1'b1;
  assign wr_req_line = wr_show_b ? stage_b_q.line : stage_a_q.line;
  assign wr_req_mask = wr_show_b ? stage_b_q.mask : stage_a_q.mask;
  assign wr_req_data = wr_show_b ? stage_b_q.data : stage_a_q.data;

  // A line without bytes leaves without a write. An abort drops the lines that were never
  // shown, as it does the queues, and keeps a shown line until it is taken.
  assign stage_a_leave = stage_a_valid_q && !wr_show_b && (!stage_a_q.write || wr_ready) &&
      !wr_defer;
  assign stage_b_leave = wr_show_b && wr_ready;
  assign stage_a_stays = stage_a_valid_q && !stage_a_leave && !(abort && stage_b_shown_q);
  assign stage_b_stays = stage_b_valid_q && !stage_b_leave && !(abort && !wr_show_b);
  assign write_take = write_valid && !abort && !(stage_a_stays && stage_b_stays);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_a_valid_q <= 1'b0;
      stage_b_valid_q <= 1'b0;
      stage_a_fresh_q <= 1'b0;
      stage_b_shown_q <= 1'b0;
    end else begin
      stage_a_valid_q <= stage_a_stays || stage_b_stays || write_take;
      stage_b_valid_q <= (stage_a_stays && stage_b_stays) || (stage_a_stays && write_take) ||
          (stage_b_stays && write_take);
      stage_a_fresh_q <= !stage_a_stays && (stage_b_stays ? !wr_show_b : write_take);
      stage_b_shown_q <= stage_a_stays && stage_b_stays && wr_show_b;
    end
  end

  always_ff @(posedge clk) begin
    if (!stage_a_stays) begin
      if (stage_b_stays) begin
        stage_a_q <= stage_b_q;
        stage_a_bank_q <= stage_b_bank_q;
      end else if (write_take) begin
        stage_a_q <= write_entry;
        stage_a_bank_q <= jm_cfg#(BUILD)::spad_bank_of(write_entry.line);
      end
    end
    if (!(stage_a_stays && stage_b_stays) && write_take) begin
      stage_b_q <= write_entry;
      stage_b_bank_q <= jm_cfg#(BUILD)::spad_bank_of(write_entry.line);
    end
  end

  // The slack flag is registered to keep the adder of the queue fill out of the path to the
  // scratchpad arbiter. A late line holds one more beat in the queue, so lines are shown late
  // only while the queue is well below its credit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slack_q <= 1'b0;
    end else begin
      wr_slack_q <= (32'(beat_count) < DEFER_LIMIT);
    end
  end

  assign write_done = stage_a_leave || stage_b_leave;
  assign done_red = wr_show_b ? stage_b_q.red : stage_a_q.red;
  assign done_pp = wr_show_b ? stage_b_q.pp : stage_a_q.pp;
  assign done_last = wr_show_b ? stage_b_q.last : stage_a_q.last;
  assign done_row_last = wr_show_b ? stage_b_q.row_last : stage_a_q.row_last;

  // completion
  logic pp_dst_done_q;
  logic pp_red_done_q;
  logic pp_done;

  assign pp_done = pp_busy && pp_dst_done_q && (pp_red_done_q || !pp_reduce);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_done <= 1'b0;
      drain_row_done <= 1'b0;
      pp_done_valid <= 1'b0;
      pp_dst_done_q <= 1'b0;
      pp_red_done_q <= 1'b0;
    end else if (abort) begin
      drain_done <= 1'b0;
      drain_row_done <= 1'b0;
      pp_done_valid <= 1'b0;
      pp_dst_done_q <= 1'b0;
      pp_red_done_q <= 1'b0;
    end else begin
      drain_done <= write_done && !done_red && !done_pp && done_last;
      drain_row_done <= write_done && !done_red && !done_pp && done_row_last;
      pp_done_valid <= pp_done && !pp_done_valid;
      if (write_done && done_pp && done_last) begin
        if (done_red) begin
          pp_red_done_q <= 1'b1;
        end else begin
          pp_dst_done_q <= 1'b1;
        end
      end
      if (pp_done_valid) begin
        pp_dst_done_q <= 1'b0;
        pp_red_done_q <= 1'b0;
      end
    end
  end

  assign busy = beat_valid || beat_head_valid || (line_mask_q != '0) || out_valid ||
      red_head_valid || stage_a_valid_q || stage_b_valid_q || drain_done || drain_row_done ||
      pp_done_valid || (red_mask_q != '0);

endmodule
