module jm_feed_walk
  import jm_pkg::*;
  import jm_feed_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE,
    parameter int unsigned DIM_W = 17,
    parameter int unsigned STRIDE_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic                   pass_valid,
    input  logic [SPAD_ADDR_W-1:0] pass_scale_addr,
    input  logic [           16:0] pass_scale_stride,
    input  logic [      DIM_W-1:0] pass_scale_items,
    input  logic [            2:0] pass_scale_count,
    input  logic [SPAD_ADDR_W-1:0] pass_data_addr,
    // stride bits above the scratchpad size wrap out
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   STRIDE_W-1:0] pass_data_stride,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      DIM_W-1:0] pass_data_lines,
    input  logic                   pass_data_interleave,
    output logic                   pass_done,

    output logic                                            req_valid,
    input  logic                                            req_ready,
    output logic          [jm_cfg#(BUILD)::LINE_ADDR_W-1:0] req_line,
    output jm_feed_meta_t                                   req_meta
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned LINE_OFS_W = $clog2(jm_spad_line_bytes(BUILD));
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD) / jm_spad_line_bytes(BUILD));
  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned ROWS_LOG2 = $clog2(ROWS);

  typedef logic [SPAD_ADDR_W-1:0] addr_t;
  typedef logic [DIM_W-1:0] dim_t;
  typedef logic [LINE_ADDR_W-1:0] line_t;

  dim_t  item_q;
  logic  second_q;
  addr_t scale_ofs_q;
  logic  last_valid_q;
  line_t last_line_q;
  dim_t  line_q;
  dim_t  pair_row_q;
  logic  pair_upper_q;
  addr_t data_ofs_q;

  logic  scale_active;
  logic  data_active;
  logic  fire;
  logic  last_req;
  // address bits above the scratchpad size wrap out
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t scale_addr;
  addr_t scale_end;
  addr_t data_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t first_line;
  line_t end_line;
  logic  straddle;
  logic  need_first;
  logic  scale_emit;
  logic  scale_step;
  logic  item_last;
  addr_t upper_ofs;
  logic  pair_has_upper;

  assign scale_active = (item_q != pass_scale_items);
  assign data_active = !scale_active && (line_q != pass_data_lines);

  // scale groups of one to four bytes, a line already read for the group
  // before is not read again and a group that crosses a line reads both
  assign scale_addr = pass_scale_addr + scale_ofs_q;
  assign scale_end = scale_addr + addr_t'(pass_scale_count) - 1'b1;
  assign first_line = scale_addr[LINE_OFS_W+:LINE_ADDR_W];
  assign end_line = scale_end[LINE_OFS_W+:LINE_ADDR_W];
  assign straddle = (first_line != end_line);
  assign need_first = !second_q && !(last_valid_q && (last_line_q == first_line));
  assign scale_emit = second_q || need_first || straddle;
  assign item_last = (item_q == pass_scale_items - 1'b1);

  // data rows, split passes alternate row r with row r + R
  assign upper_ofs = addr_t'({pass_data_stride, ROWS_LOG2'(0)});
  assign data_addr = pass_data_addr + data_ofs_q + (pair_upper_q ? upper_ofs : '0);
  assign pair_has_upper = (pair_row_q + dim_t'(ROWS)) < pass_data_lines;

  always_comb begin
    req_meta = '0;
    if (scale_active) begin
      req_line = need_first ? first_line : end_line;
      req_meta.scale = 1'b1;
    end else begin
      req_line = data_addr[LINE_OFS_W+:LINE_ADDR_W];
      req_meta.offset = FEED_OFS_W'(data_addr[LINE_OFS_W-1:0]);
    end
  end

  assign req_valid = pass_valid && !flush && ((scale_active && scale_emit) || data_active);
  assign fire = req_valid && req_ready;
  assign scale_step = pass_valid && !flush && scale_active
      && (scale_emit ? (fire && !(need_first && straddle)) : 1'b1);
  assign last_req = scale_active ? (item_last && (pass_data_lines == '0)) :
      (line_q == pass_data_lines - 1'b1);
  assign pass_done = scale_active ? (scale_step && last_req) : ((fire && last_req)
      || (pass_valid && !flush && !data_active));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q <= '0;
      second_q <= 1'b0;
      scale_ofs_q <= '0;
      last_valid_q <= 1'b0;
      last_line_q <= '0;
      line_q <= '0;
      pair_row_q <= '0;
      pair_upper_q <= 1'b0;
      data_ofs_q <= '0;
    end else if (flush || pass_done) begin
      item_q <= '0;
      second_q <= 1'b0;
      scale_ofs_q <= '0;
      last_valid_q <= 1'b0;
      line_q <= '0;
      pair_row_q <= '0;
      pair_upper_q <= 1'b0;
      data_ofs_q <= '0;
    end else if (scale_active) begin
      if (fire) begin
        last_valid_q <= 1'b1;
        last_line_q <= req_line;
        second_q <= need_first && straddle;
      end
      if (scale_step) begin
        item_q <= item_q + 1'b1;
        scale_ofs_q <= scale_ofs_q + addr_t'(pass_scale_stride);
      end
    end else if (fire) begin
      line_q <= line_q + 1'b1;
      if (pass_data_interleave && !pair_upper_q && pair_has_upper) begin
        pair_upper_q <= 1'b1;
      end else begin
        pair_upper_q <= 1'b0;
        pair_row_q   <= pair_row_q + 1'b1;
        data_ofs_q   <= data_ofs_q + addr_t'(pass_data_stride);
      end
    end
  end

endmodule
