module jm_spad_chk
  import jm_pkg::*;
#(
    parameter jm_build_e   BUILD       = JM_BUILD_LARGE,
    parameter int unsigned BANKS       = 16,
    parameter int unsigned LINE_BYTES  = 64,
    parameter int unsigned LINE_ADDR_W = 14
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                      [SPAD_REQUESTERS-1:0] unit_spad_req_valid,
    input logic                      [SPAD_REQUESTERS-1:0] spad_unit_req_ready,
    input jm_cfg#(BUILD)::spad_req_t [SPAD_REQUESTERS-1:0] unit_spad_req,
    input logic                      [SPAD_REQUESTERS-1:0] spad_unit_rsp_valid
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned PORTS = SPAD_REQUESTERS;
  localparam logic [PORTS-1:0] WRITE_PORTS = (PORTS'(1) << SPAD_DMA_WR) | (PORTS'(1) << SPAD_PP_WR);
  localparam int unsigned WAIT_WORST = 15;
  localparam int unsigned FEED_ACT_WAIT_WORST = 8;
  localparam int unsigned WAIT_W = $clog2(WAIT_WORST + 2);
  localparam int unsigned LINES = jm_spad_bytes(BUILD) / LINE_BYTES;
  localparam int unsigned COUNT_W = 32;

  // local sizes against jm_cfg
  initial begin
    assert (BANKS == cfg::BANKS);
    assert (LINE_BYTES == cfg::LINE_BYTES);
    assert (LINE_ADDR_W == cfg::LINE_ADDR_W);
    assert ((1 << LINE_ADDR_W) == LINES);
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic accept;
    logic accept_read;
    logic [SPAD_RD_LAT-1:0] read_history_q;
    logic [COUNT_W-1:0] read_count_q;
    logic [COUNT_W-1:0] response_count_q;
    logic [WAIT_W-1:0] wait_q;

    assign accept = unit_spad_req_valid[port] && spad_unit_req_ready[port];
    assign accept_read = accept && !unit_spad_req[port].write;

    // handshake
    assert property (@(posedge clk) disable iff (!rst_n)
        (unit_spad_req_valid[port] && !spad_unit_req_ready[port]) |=> unit_spad_req_valid[port])
    else $error("spad port %0d dropped valid before ready", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        (unit_spad_req_valid[port] && !spad_unit_req_ready[port]) |=> $stable(
        unit_spad_req[port]
    ))
    else $error("spad port %0d changed its request before ready", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        unit_spad_req_valid[port] |-> (unit_spad_req[port].write == WRITE_PORTS[port]))
    else $error("spad port %0d request of the wrong kind", port);

    // the line address covers the scratchpad exactly
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_spad_req_valid[port] |-> ((COUNT_W'(unit_spad_req[port].line)) < COUNT_W'(LINES)))
    else $error("spad port %0d line %0h outside the scratchpad", port, unit_spad_req[port].line);

    // reads answered after exactly SPAD_RD_LAT cycles, writes never
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_history_q   <= '0;
        read_count_q     <= '0;
        response_count_q <= '0;
      end else begin
        read_history_q <= {read_history_q[SPAD_RD_LAT-2:0], accept_read};
        if (accept_read) begin
          read_count_q <= read_count_q + 1'b1;
        end
        if (spad_unit_rsp_valid[port]) begin
          response_count_q <= response_count_q + 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        spad_unit_rsp_valid[port] == read_history_q[SPAD_RD_LAT-1])
    else $error("spad port %0d response not %0d cycles after its read", port, SPAD_RD_LAT);

    assert property (@(posedge clk) disable iff (!rst_n)
        read_count_q == response_count_q + COUNT_W'($countones(
        read_history_q
    )))
    else $error("spad port %0d reads %0d responses %0d", port, read_count_q, response_count_q);

    // wait bound
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!unit_spad_req_valid[port] || spad_unit_req_ready[port]) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        wait_q <= WAIT_W'((port == int'(SPAD_FEED_ACT)) ? FEED_ACT_WAIT_WORST : WAIT_WORST))
    else $error("spad port %0d waited %0d cycles", port, wait_q);
  end

endmodule
