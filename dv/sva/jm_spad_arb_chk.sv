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

  // post-processor read behind its own write until urgent
  assert property (@(posedge clk) disable iff (!rst_n)
      (port_arb_request[SPAD_PP_WR] && !port_arb_urgent[SPAD_PP_RD]) |-> !arb_port_grant[SPAD_PP_RD])
  else $error("spad post-processor read granted over its own write before turning urgent");

  // two ports asking for this bank in one cycle, every pair
  covergroup cg_conflict with function sample (int unsigned pair);
    cp_pair: coverpoint pair {
      bins dma_wr_dma_rd = {1};
      bins dma_wr_feed_act = {2};
      bins dma_wr_feed_wt = {3};
      bins dma_wr_feed_scale = {4};
      bins dma_wr_pp_rd = {5};
      bins dma_wr_pp_wr = {6};
      bins dma_rd_feed_act = {10};
      bins dma_rd_feed_wt = {11};
      bins dma_rd_feed_scale = {12};
      bins dma_rd_pp_rd = {13};
      bins dma_rd_pp_wr = {14};
      bins feed_act_feed_wt = {19};
      bins feed_act_feed_scale = {20};
      bins feed_act_pp_rd = {21};
      bins feed_act_pp_wr = {22};
      bins feed_wt_feed_scale = {28};
      bins feed_wt_pp_rd = {29};
      bins feed_wt_pp_wr = {30};
      bins feed_scale_pp_rd = {37};
      bins feed_scale_pp_wr = {38};
      bins pp_rd_pp_wr = {46};
    }
  endgroup

  cg_conflict conflict_cover = new;

  always @(posedge clk) begin
    for (int first = 0; first < PORTS; first++) begin
      for (int second = first + 1; second < PORTS; second++) begin
        if (rst_n && port_arb_request[first] && port_arb_request[second]) begin
          conflict_cover.sample(first * 8 + second);
        end
      end
    end
  end

endmodule
