module jm_spad_arb
  import jm_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [SPAD_REQUESTERS-1:0] port_arb_request,
    input  logic [SPAD_REQUESTERS-1:0] port_arb_urgent,
    input  logic [SPAD_REQUESTERS-1:0] port_arb_partial,
    output logic [SPAD_REQUESTERS-1:0] arb_port_grant
);

  localparam int unsigned PORTS = SPAD_REQUESTERS;
  localparam logic [PORTS-1:0] FEED_PORTS =
      (PORTS'(1) << SPAD_FEED_ACT) | (PORTS'(1) << SPAD_FEED_WT) | (PORTS'(1) << SPAD_FEED_SCALE);
  localparam logic [PORTS-1:0] PP_RD_PORT = PORTS'(1) << SPAD_PP_RD;

  logic busy_q;
  logic [PORTS-1:0] rotate_above_q;
  logic [PORTS-1:0] urgent_request;
  logic [PORTS-1:0] feed_request;
  logic [PORTS-1:0] other_request;
  logic [PORTS-1:0] yield_request;
  logic [PORTS-1:0] urgent_grant;
  logic [PORTS-1:0] feed_grant;
  logic [PORTS-1:0] other_grant;
  logic rotate_update;
  logic [PORTS-1:0] rotate_above_next;

  function automatic logic [PORTS-1:0] lowest(input logic [PORTS-1:0] vector);
    logic [PORTS-1:0] below;
    below = '0;
    for (int port = 1; port < PORTS; port++) begin
      below[port] = below[port-1] | vector[port-1];
    end
    return vector & ~below;
  endfunction

  function automatic logic [PORTS-1:0] rotate_pick(input logic [PORTS-1:0] vector,
                                                   input logic [PORTS-1:0] above);
    return (|(vector & above)) ? lowest(vector & above) : lowest(vector);
  endfunction

  // A widening post-process writes one line per source beat and has no slack there, so the
  // post-processor's read yields the bank to its own write until the read turns urgent.
  assign yield_request = port_arb_request[SPAD_PP_WR] ? PP_RD_PORT : '0;

  // request classes
  assign urgent_request = port_arb_request & port_arb_urgent;
  assign feed_request = port_arb_request & FEED_PORTS;
  assign other_request = port_arb_request & ~FEED_PORTS & ~yield_request;

  assign urgent_grant = rotate_pick(urgent_request, rotate_above_q);
  assign feed_grant = lowest(feed_request);
  assign other_grant = rotate_pick(other_request, rotate_above_q);

  // Urgent requests go first, then the feeder in port order, then the others in turn. Feeder
  // ports age like the others, so activations cannot starve weights or scales.
  always_comb begin
    arb_port_grant = '0;
    rotate_update  = 1'b0;
    if (!busy_q) begin
      if (|urgent_request) begin
        arb_port_grant = urgent_grant;
        rotate_update  = 1'b1;
      end else if (|feed_request) begin
        arb_port_grant = feed_grant;
      end else if (|other_request) begin
        arb_port_grant = other_grant;
        rotate_update  = 1'b1;
      end
    end
  end

  // ports after the winner go first next time
  always_comb begin
    rotate_above_next = '0;
    for (int port = 1; port < PORTS; port++) begin
      rotate_above_next[port] = rotate_above_next[port-1] | arb_port_grant[port-1];
    end
  end

  // a partial write holds the bank for its merge cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= |(arb_port_grant & port_arb_partial);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_above_q <= '0;
    end else if (rotate_update) begin
      rotate_above_q <= rotate_above_next;
    end
  end

endmodule
