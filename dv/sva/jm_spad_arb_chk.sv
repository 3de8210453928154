module jm_spad_arb_chk
  import jm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [SPAD_REQUESTERS-1:0] port_arb_request,
    input logic [SPAD_REQUESTERS-1:0] port_arb_urgent,
    input logic [SPAD_REQUESTERS-1:0] port_arb_partial,
    input logic [SPAD_REQUESTERS-1:0] arb_port_grant,
    input logic                       busy
);

  localparam int unsigned PORTS = SPAD_REQUESTERS;
  localparam logic [PORTS-1:0] FEED_PORTS =
      (PORTS'(1) << SPAD_FEED_ACT) | (PORTS'(1) << SPAD_FEED_WT) | (PORTS'(1) << SPAD_FEED_SCALE);

  logic [PORTS-1:0] urgent_request;
  logic [PORTS-1:0] feed_request;
  logic [PORTS-1:0] first_feed;

  assign urgent_request = port_arb_request & port_arb_urgent;
  assign feed_request = port_arb_request & FEED_PORTS;
  assign first_feed = feed_request & (~feed_request + 1'b1);

  // one grant per bank, only to a requester
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_port_grant))
  else $error("spad bank granted to several ports: %b", arb_port_grant);

  assert property (@(posedge clk) disable iff (!rst_n) (arb_port_grant & ~port_arb_request) == '0)
  else $error("spad grant without request: %b of %b", arb_port_grant, port_arb_request);

  // merge cycle and work conservation
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> (arb_port_grant == '0))
  else $error("spad bank granted during its merge cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      (|(arb_port_grant & port_arb_partial)) |=> busy);

  assert property (@(posedge clk) disable iff (!rst_n)
      (!busy && (port_arb_request != '0)) |-> (arb_port_grant != '0))
  else $error("spad bank idle with requests pending: %b", port_arb_request);

  // class order
  assert property (@(posedge clk) disable iff (!rst_n)
      (!busy && (urgent_request != '0)) |-> ((arb_port_grant & urgent_request) != '0))
  else
    $error("spad urgent request passed over: urgent %b grant %b", urgent_request, arb_port_grant);

  assert property (@(posedge clk) disable iff (!rst_n)
      (!busy && (urgent_request == '0) && (feed_request != '0)) |-> (arb_port_grant == first_feed))
  else $error("spad feeder order broken: feeder %b grant %b", feed_request, arb_port_grant);

endmodule
