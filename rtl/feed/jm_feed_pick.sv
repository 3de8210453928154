module jm_feed_pick
  import jm_pkg::*;
  import jm_feed_pkg::*;
#(
    parameter jm_build_e   BUILD = JM_BUILD_LARGE,
    parameter int unsigned DIM_W = 17
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [SPAD_ADDR_W-1:0] pass_scale_addr,
    input logic [           16:0] pass_scale_stride,
    input logic [      DIM_W-1:0] pass_scale_items,
    input logic [            2:0] pass_scale_count,
    input logic                   pass_scale_keep,

    input  logic                                   line_valid,
    output logic                                   line_pop,
    input  logic [8*jm_spad_line_bytes(BUILD)-1:0] line_data,

    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [BLOCKS_MAX-1:0][7:0] out_scale,
    output logic                       pass_done
);

  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD) / LINE_BYTES);

  typedef logic [SPAD_ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_BYTES-1:0][7:0] bytes_t;

  logic   [       DIM_W-1:0]      item_q;
  addr_t                          ofs_q;
  logic                           cur_valid_q;
  line_t                          cur_line_q;
  bytes_t                         cur_data_q;
  logic                           prev_valid_q;
  line_t                          prev_line_q;
  bytes_t                         prev_data_q;

  // address bits above the scratchpad size wrap out
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t                          addr;
  addr_t                          end_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t                          first_line;
  line_t                          end_line;
  logic                           active;
  logic                           held;
  logic                           stale_q;
  logic                           straddle;
  logic                           have_cur;
  logic                           have_both;
  logic                           fetch_only;
  logic                           fire;
  logic                           item_last;
  bytes_t                         low_data;
  bytes_t                         high_data;
  logic   [2*LINE_BYTES-1:0][7:0] joined;

  // lines arrive in the order the walker asked for them, each once per pass,
  // so the line a group needs is either held or at the head
  assign addr = pass_scale_addr + ofs_q;
  assign end_addr = addr + addr_t'(pass_scale_count) - 1'b1;
  assign first_line = addr[LINE_OFS_W+:LINE_ADDR_W];
  assign end_line = end_addr[LINE_OFS_W+:LINE_ADDR_W];
  assign active = (item_q != pass_scale_items);
  assign straddle = (first_line != end_line);
  // lines held from an earlier tile are not used again
  assign held = pass_scale_keep || !stale_q;
  assign have_cur = held && cur_valid_q && (cur_line_q == first_line);
  assign have_both = have_cur || (held && prev_valid_q && (prev_line_q == first_line)
      && cur_valid_q && (cur_line_q == end_line));
  assign fetch_only = straddle && !have_cur && !have_both;

  always_comb begin
    if (!straddle) begin
      out_valid = active && (have_cur || line_valid);
      low_data  = have_cur ? cur_data_q : line_data;
      high_data = '0;
    end else if (have_both && !have_cur) begin
      out_valid = active;
      low_data  = prev_data_q;
      high_data = cur_data_q;
    end else begin
      out_valid = active && have_cur && line_valid;
      low_data  = cur_data_q;
      high_data = line_data;
    end
  end

  assign fire = out_valid && out_ready;
  assign line_pop = active && line_valid && !flush
      && (fetch_only || (fire && !(straddle ? (have_both && !have_cur) : have_cur)));
  assign item_last = (item_q == pass_scale_items - 1'b1);
  assign pass_done = fire && item_last;

  assign joined = {high_data, low_data};

  // bytes past the count belong to blocks past K and take scale one
  always_comb begin
    for (int j = 0; j < BLOCKS_MAX; j++) begin
      if (3'(j) < pass_scale_count) begin
        out_scale[j] = joined[(LINE_OFS_W+1)'(addr[LINE_OFS_W-1:0])+(LINE_OFS_W+1)'(j)];
      end else begin
        out_scale[j] = SCALE_ONE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q <= '0;
      ofs_q <= '0;
      cur_valid_q <= 1'b0;
      prev_valid_q <= 1'b0;
      cur_line_q <= '0;
      prev_line_q <= '0;
      stale_q <= 1'b1;
    end else if (flush) begin
      stale_q <= 1'b1;
      item_q <= '0;
      ofs_q <= '0;
      cur_valid_q <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      // only the last line carries over to the next pass, as in the walker
      if (fire && item_last) begin
        item_q       <= '0;
        ofs_q        <= '0;
        stale_q      <= 1'b1;
        prev_valid_q <= 1'b0;
      end else if (fire) begin
        item_q <= item_q + 1'b1;
        ofs_q  <= ofs_q + addr_t'(pass_scale_stride);
      end
      if (line_pop && !(fire && item_last)) begin
        stale_q <= 1'b0;
      end
      if (line_pop) begin
        cur_valid_q  <= 1'b1;
        cur_line_q   <= (fetch_only || !straddle) ? first_line : end_line;
        prev_valid_q <= cur_valid_q && held && !(fire && item_last);
        prev_line_q  <= cur_line_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_pop) begin
      cur_data_q  <= line_data;
      prev_data_q <= cur_data_q;
    end
  end

endmodule
