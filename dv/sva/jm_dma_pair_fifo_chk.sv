module jm_dma_pair_fifo_chk #(
    parameter int unsigned DEPTH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic first_valid,
    input logic second_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // occupancy bound
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("pair fifo count %0d above depth %0d", count, DEPTH);

  // no entry offered without room, so nothing is dropped
  assert property (@(posedge clk) disable iff (!rst_n) (first_valid || second_valid) |-> in_ready)
  else $error("pair fifo entry offered without room");

  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);

  // occupancy follows the pushes and pops
  logic [31:0] count_expected_q;

  always_ff @(posedge clk) begin
    count_expected_q <= 32'(count) + (in_ready ? 32'(first_valid) + 32'(second_valid) : 32'd0)
        - ((out_valid && out_ready) ? 32'd1 : 32'd0);
  end

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> 32'(count) == count_expected_q);

endmodule
