module jm_vpu_out_chk (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic beat_push,
    input logic beat_in_ready,
    input logic red_flush,
    input logic red_in_ready
);

  // queues are credited, never pushed when full
  assert property (@(posedge clk) disable iff (!rst_n || abort) beat_push |-> beat_in_ready)
  else $error("beat queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n || abort) red_flush |-> red_in_ready)
  else $error("reduction line queue overflow");

endmodule
