module jm_feed_wtcol_chk
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic        pass_valid,
    input logic [16:0] pass_lines,
    input logic        pass_done,
    input logic        line_valid,
    input logic        line_pop,
    input logic        tile_valid,
    input logic        tile_free,
    input logic        tile_split,

    input logic [                            1:0] full,
    input logic                                   fill_sel,
    input logic                                   read_sel,
    input logic [$clog2(jm_array_dim(BUILD))-1:0] column_idx
);

  localparam int unsigned COLS = jm_array_dim(BUILD);

  assert property (@(posedge clk) disable iff (!rst_n) line_pop |-> (line_valid && pass_valid
      && !full[fill_sel]))
  else $error("column buffer took a line into a full buffer");

  // one stored row per column, half the columns in split mode
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid |-> (pass_lines != '0)
      && (pass_lines <= 17'(COLS)));

  // only the small build splits the array
  assert property (@(posedge clk) disable iff (!rst_n) (tile_valid && tile_split) |->
      (BUILD == JM_BUILD_SMALL));

  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, column_idx} < ($clog2(
      COLS
  ) + 1)'(COLS));

  assert property (@(posedge clk) disable iff (!rst_n) tile_valid == full[read_sel]);

  assert property (@(posedge clk) disable iff (!rst_n) tile_free |-> tile_valid);

  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> line_pop);

  assert property (@(posedge clk) disable iff (!rst_n) flush |=> (full == '0));

endmodule
