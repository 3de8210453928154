module jm_dma_wr_pack
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  logic                       burst_valid,
    output logic                       burst_ready,
    input  jm_dma_cfg#(BUILD)::burst_t burst,

    input  logic                                        line_valid,
    output logic                                        line_ready,
    input  logic [jm_dma_cfg#(BUILD)::LINE_BYTES*8-1:0] line_data,

    output logic                         beat_valid,
    input  logic                         beat_ready,
    output jm_dma_cfg#(BUILD)::wr_beat_t beat
);

  typedef jm_dma_cfg#(BUILD) dcfg;
  typedef dcfg::wr_beat_t wr_beat_t;

  localparam int unsigned BUS_BYTES = dcfg::BUS_BYTES;
  localparam int unsigned BUS_OFS_W = dcfg::BUS_OFS_W;
  localparam int unsigned LINE_BYTES = dcfg::LINE_BYTES;
  localparam int unsigned LINE_OFS_W = dcfg::LINE_OFS_W;
  localparam int unsigned SPAD_AW = dcfg::SPAD_AW;

  // beat gathered from at most two lines, still in line alignment
  typedef struct packed {
    logic token;
    logic last;
    logic [LINE_BYTES*8-1:0] window;
    logic [LINE_OFS_W-1:0] offset;
    logic [BUS_OFS_W-1:0] first_byte;
    logic [BUS_OFS_W-1:0] last_byte;
    logic desc_end;
    logic [DMA_SEQ_W-1:0] seq;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } gather_t;

  logic advance;
  logic beat_first_q;
  logic [AXI_LEN_W-1:0] beat_index_q;
  logic [SPAD_AW-1:0] beat_pos_q;
  logic ahead_valid_q;
  logic [LINE_BYTES*8-1:0] ahead_line_q;
  logic [LINE_BYTES*8-1:0] prev_line_q;
  logic [LINE_BYTES*8-1:0] cur_line_q;

  logic [AXI_LEN_W-1:0] beat_index;
  logic [SPAD_AW-1:0] beat_pos;
  logic [LINE_OFS_W-1:0] offset;
  logic burst_last;
  logic row_first;
  logic row_last;
  logic [BUS_OFS_W-1:0] first_byte;
  logic [BUS_OFS_W-1:0] last_byte;
  logic start_wraps;
  logic end_wraps;
  logic need_pair;
  logic need_pop;
  logic use_prev;
  logic first_valid;
  logic [LINE_BYTES*8-1:0] first_line;
  logic pair_valid;
  logic use_lines;
  logic ahead_load;
  logic ahead_clear;
  logic take_token;
  logic take_beat;
  logic line_pop;
  logic [LINE_BYTES*8-1:0] next_prev;
  logic [LINE_BYTES*8-1:0] next_cur;

  logic a_valid_q;
  gather_t a_q;
  gather_t a_next;
  logic b_valid_q;
  wr_beat_t b_q;
  wr_beat_t b_next;
  logic [LINE_BYTES*8-1:0] rotated;

  assign advance = !b_valid_q || beat_ready;

  // beat position and the lines it needs
  assign beat_index = beat_first_q ? '0 : beat_index_q;
  assign beat_pos = beat_first_q ? burst.position : beat_pos_q;
  assign offset = beat_pos[LINE_OFS_W-1:0];
  assign burst_last = (beat_index == burst.len);
  assign row_first = beat_first_q && burst.row_first;
  assign row_last = burst_last && burst.row_last;
  assign first_byte = row_first ? burst.first_byte : '0;
  assign last_byte = row_last ? burst.last_byte : '1;
  assign start_wraps = ({1'b0, offset} + (LINE_OFS_W + 1)'(first_byte)) >=
      (LINE_OFS_W + 1)'(LINE_BYTES);
  assign end_wraps = ({1'b0, offset} + (LINE_OFS_W + 1)'(last_byte)) >=
      (LINE_OFS_W + 1)'(LINE_BYTES);

  // the first beat of a row may need two new lines
  always_comb begin
    if (row_first) begin
      use_prev  = end_wraps && !start_wraps;
      need_pair = use_prev;
      need_pop  = 1'b1;
    end else begin
      use_prev  = end_wraps;
      need_pair = 1'b0;
      need_pop  = (offset == '0) || end_wraps;
    end
  end

  // the line ahead register holds the oldest line, so a pair is the register and the fifo head
  assign first_valid = ahead_valid_q || line_valid;
  assign first_line = ahead_valid_q ? ahead_line_q : line_data;
  assign pair_valid = ahead_valid_q && line_valid;

  assign take_token = advance && burst_valid && burst.marker;
  assign take_beat = advance && burst_valid && !burst.marker &&
      (need_pair ? pair_valid : (!need_pop || first_valid));
  assign use_lines = take_beat && need_pop;
  assign burst_ready = take_token || (take_beat && burst_last);

  // fifo pops: into the window directly, behind the line ahead, or to refill it
  always_comb begin
    line_pop = 1'b0;
    ahead_load = 1'b0;
    ahead_clear = 1'b0;
    if (use_lines && need_pair) begin
      line_pop = 1'b1;
      ahead_clear = 1'b1;
    end else if (use_lines && ahead_valid_q) begin
      line_pop = line_valid;
      ahead_load = line_valid;
      ahead_clear = !line_valid;
    end else if (use_lines) begin
      line_pop = 1'b1;
    end else if (!ahead_valid_q && line_valid) begin
      line_pop   = 1'b1;
      ahead_load = 1'b1;
    end
  end

  assign line_ready = line_pop;

  always_comb begin
    next_prev = prev_line_q;
    next_cur  = cur_line_q;
    if (use_lines && need_pair) begin
      next_prev = ahead_line_q;
      next_cur  = line_data;
    end else if (use_lines) begin
      next_prev = cur_line_q;
      next_cur  = first_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_first_q <= 1'b1;
      beat_index_q <= '0;
      beat_pos_q <= '0;
      ahead_valid_q <= 1'b0;
    end else begin
      if (ahead_load) begin
        ahead_valid_q <= 1'b1;
      end else if (ahead_clear) begin
        ahead_valid_q <= 1'b0;
      end
      if (take_beat) begin
        beat_first_q <= burst_last;
        beat_index_q <= beat_index + 1'b1;
        beat_pos_q   <= beat_pos + SPAD_AW'(BUS_BYTES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_load) begin
      ahead_line_q <= line_data;
    end
    if (use_lines) begin
      prev_line_q <= next_prev;
      cur_line_q  <= next_cur;
    end
  end

  // gather stage, bytes at or above the offset come from the older line
  always_comb begin
    a_next = '0;
    a_next.token = burst.marker;
    a_next.last = burst_last;
    a_next.offset = offset;
    a_next.first_byte = first_byte;
    a_next.last_byte = last_byte;
    a_next.desc_end = burst.desc_end;
    a_next.seq = burst.seq;
    a_next.addr = burst.addr;
    a_next.len = burst.len;
    for (int unsigned position = 0; position < LINE_BYTES; position++) begin
      a_next.window[position*8+:8] = (use_prev && (LINE_OFS_W'(position) >= offset)) ?
          next_prev[position*8+:8] : next_cur[position*8+:8];
    end
  end

  // alignment stage, beat byte j is window byte (offset + j) mod LINE_BYTES
  assign rotated = (a_q.window >> (a_q.offset * 8)) |
      (a_q.window << ((LINE_OFS_W + 1)'(LINE_BYTES) - {1'b0, a_q.offset}) * 8);

  always_comb begin
    b_next = '0;
    b_next.token = a_q.token;
    b_next.last = a_q.last;
    b_next.data = rotated[BUS_BYTES*8-1:0];
    b_next.desc_end = a_q.desc_end;
    b_next.seq = a_q.seq;
    b_next.addr = a_q.addr;
    b_next.len = a_q.len;
    for (int unsigned index = 0; index < BUS_BYTES; index++) begin
      b_next.strb[index] = !a_q.token && (BUS_OFS_W'(index) >= a_q.first_byte) &&
          (BUS_OFS_W'(index) <= a_q.last_byte);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= take_beat || take_token;
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      a_q <= a_next;
      b_q <= b_next;
    end
  end

  assign beat_valid = b_valid_q;
  assign beat = b_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // line reads are planned upstream, and a narrow bus takes the low part of the rotated window
  logic unused_fields;
  assign unused_fields = ^{burst.lines_none, burst.line_first, burst.line_last, rotated};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
