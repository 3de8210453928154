module jm_vpu_out_chk #(
    parameter int unsigned LINE_ADDR_W = 14
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort,
    input logic                   beat_push,
    input logic                   beat_in_ready,
    input logic                   red_flush,
    input logic                   red_in_ready,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic [LINE_ADDR_W-1:0] wr_req_line,
    input logic                   wr_meet,
    input logic                   wr_defer,
    input logic                   wr_show_b,
    input logic [LINE_ADDR_W-1:0] stage_a_line,
    input logic                   stage_b_pp,
    input logic                   stage_b_red,
    input logic                   stage_b_last
);

  // queues are credited, never pushed when full
  assert property (@(posedge clk) disable iff (!rst_n || abort) beat_push |-> beat_in_ready)
  else $error("beat queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n || abort) red_flush |-> red_in_ready)
  else $error("reduction line queue overflow");

  // a line is passed over once, and then shown until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_meet |=> !wr_meet || (stage_a_line != $past(
      stage_a_line
  )))
  else $error("write line passed over twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_defer |=> wr_valid && (wr_req_line == $past(
      stage_a_line
  )))
  else $error("deferred write line not shown in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_show_b && wr_ready && !abort |=> wr_valid && (wr_req_line == $past(
      stage_a_line
  )))
  else $error("write line passed over not shown after the line that went first");

  // only post-process data lines go first, never the last line of a command
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_show_b |-> stage_b_pp && !stage_b_red && !stage_b_last)
  else $error("write line moved ahead that must keep its order");

endmodule
