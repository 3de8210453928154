module jm_feed_reader_chk
  import jm_pkg::*;
#(
    parameter jm_build_e   BUILD = JM_BUILD_LARGE,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                                            spad_req_valid,
    input logic                                            spad_req_ready,
    input jm_cfg#(BUILD)::spad_req_t                       spad_req,
    input logic                                            spad_rsp_valid,
    input logic                                            flight_valid,
    input logic                                            land,
    input logic                                            land_ready,
    input logic                      [$clog2(DEPTH+1)-1:0] credit
);

  // request held until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      (spad_req_valid && !spad_req_ready && !flush) |=> (flush || (spad_req_valid
      && $stable(
      spad_req
  ))))
  else $error("scratchpad request changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) spad_req_valid |-> !spad_req.write);

  // data returns exactly SPAD_RD_LAT cycles after acceptance
  assert property (@(posedge clk) disable iff (!rst_n) spad_rsp_valid == flight_valid)
  else $error("scratchpad data out of step with the reads in flight");

  // credits keep the landing buffer from overflowing
  assert property (@(posedge clk) disable iff (!rst_n) land |-> land_ready)
  else $error("landing buffer overflow");

  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, credit} <= ($clog2(
      DEPTH + 1
  ) + 1)'(DEPTH));

endmodule
