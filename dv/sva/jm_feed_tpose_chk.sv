module jm_feed_tpose_chk #(
    parameter int unsigned LINE_BYTES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic       pass_valid,
    input logic       pass_fp4,
    input logic [9:0] pass_rows,
    input logic       pass_done,
    input logic       line_valid,
    input logic       line_pop,
    input logic       row_valid,
    input logic       row_pop,

    input logic fire,
    input logic block_end,
    input logic [9:0] block_rows,
    input logic [1:0] full,
    input logic fill_sel,
    input logic read_sel,
    input logic [$clog2(2*LINE_BYTES)-1:0] read_idx,
    input logic [1:0][$clog2(2*LINE_BYTES):0] count
);

  // a line is taken only into an empty buffer and only when one is offered
  assert property (@(posedge clk) disable iff (!rst_n) line_pop |-> (line_valid && pass_valid))
  else $error("transpose buffer took a line that was not offered");

  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !full[fill_sel])
  else $error("transpose buffer written while full");

  // a block holds one line of A elements at most and never more rows than its pass
  assert property (@(posedge clk) disable iff (!rst_n) block_end |-> ((block_rows != '0)
      && (block_rows <= (pass_fp4 ? 10'(2 * LINE_BYTES) : 10'(LINE_BYTES)))
      && (block_rows <= pass_rows)))
  else $error("transpose block size out of range");

  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> block_end);

  // rows leave in order from a full buffer, never past its count
  assert property (@(posedge clk) disable iff (!rst_n) row_valid == full[read_sel]);

  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> (count[read_sel] != '0)
      && ({1'b0, read_idx} < count[read_sel]))
  else $error("transpose row index past the block");

  // the buffer being launched is not refilled until its last row has left
  assert property (@(posedge clk) disable iff (!rst_n) (full[read_sel] && (fill_sel == read_sel))
      |-> !fire);

  // a flush empties both buffers
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> (full == '0));

  // once both buffers are full the launcher alone can make room
  assert property (@(posedge clk) disable iff (!rst_n || flush) (full == 2'b11) |-> !line_pop);

  // rows are taken only when present
  assert property (@(posedge clk) disable iff (!rst_n) row_pop |-> row_valid || flush);

endmodule
