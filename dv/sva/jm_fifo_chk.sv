module jm_fifo_chk #(
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // occupancy bound
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("fifo count %0d above depth %0d", count, DEPTH);

  // no push into a full fifo
  assert property (@(posedge clk) disable iff (!rst_n) (32'(count) == DEPTH) |-> !in_ready);

  // no pop from an empty fifo
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);

  // occupancy follows the handshakes
  logic [31:0] count_expected_q;

  always_ff @(posedge clk) begin
    count_expected_q <= 32'(count) + ((in_valid && in_ready) ? 32'd1 : 32'd0)
        - ((out_valid && out_ready) ? 32'd1 : 32'd0);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> 32'(count) == count_expected_q);

endmodule
