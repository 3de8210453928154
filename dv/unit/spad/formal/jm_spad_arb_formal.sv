module jm_spad_arb_formal
  import jm_pkg::*;
(
    input logic                       clk,
    input logic [SPAD_REQUESTERS-1:0] request_valid,
    input logic [SPAD_REQUESTERS-1:0] request_partial
);

  localparam int unsigned PORTS = SPAD_REQUESTERS;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned WAIT_WORST = 15;
  localparam int unsigned FEED_ACT_WAIT_WORST = 8;
  localparam logic [PORTS-1:0] WRITE_PORTS = (PORTS'(1) << SPAD_DMA_WR) | (PORTS'(1) << SPAD_PP_WR);

  logic rst_n;
  logic initial_q = 1'b1;
  logic [PORTS-1:0] urgent;
  logic [PORTS-1:0] grant;
  logic [PORTS-1:0] valid_q;
  logic [PORTS-1:0] grant_q;
  logic [PORTS-1:0] partial_q;
  logic [PORTS-1:0][COUNT_W-1:0] refused_q;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assign rst_n = !initial_q;

  // one bank with the age counters of every port
  jm_spad_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_arb_request(request_valid),
      .port_arb_urgent (urgent),
      .port_arb_partial(request_partial & WRITE_PORTS),
      .arb_port_grant  (grant)
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    jm_spad_age u_age (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_age_valid (request_valid[port]),
        .port_age_accept(grant[port]),
        .age_arb_urgent (urgent[port])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refused_q[port] <= '0;
      end else if (!request_valid[port] || grant[port]) begin
        refused_q[port] <= '0;
      end else if (refused_q[port] != '1) begin
        refused_q[port] <= refused_q[port] + 1'b1;
      end
    end
  end

  // requesters hold valid and payload until granted
  always_ff @(posedge clk) begin
    valid_q   <= request_valid;
    grant_q   <= grant;
    partial_q <= request_partial;
  end

  always_ff @(posedge clk) begin
    if (!initial_q) begin
      for (int port = 0; port < PORTS; port++) begin
        if (valid_q[port] && !grant_q[port]) begin
          assume (request_valid[port]);
          assume (request_partial[port] == partial_q[port]);
        end
      end
    end
  end

  // wait bounds, and traces that reach them
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        assert (refused_q[port] <= COUNT_W'(WAIT_WORST));
      end
      assert (refused_q[SPAD_FEED_ACT] <= COUNT_W'(FEED_ACT_WAIT_WORST));
      cover (refused_q[SPAD_DMA_RD] == COUNT_W'(WAIT_WORST));
      cover (refused_q[SPAD_PP_RD] == COUNT_W'(WAIT_WORST));
      cover (refused_q[SPAD_FEED_ACT] == COUNT_W'(FEED_ACT_WAIT_WORST));
    end
  end

  // post-processor read behind its own write until urgent
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(request_valid[SPAD_PP_WR] && !urgent[SPAD_PP_RD] && grant[SPAD_PP_RD]));
      cover (request_valid[SPAD_PP_WR] && grant[SPAD_PP_RD]);
    end
  end

endmodule
