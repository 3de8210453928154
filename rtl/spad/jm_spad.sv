module jm_spad
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  logic                      [SPAD_REQUESTERS-1:0] unit_spad_req_valid,
    output logic                      [SPAD_REQUESTERS-1:0] spad_unit_req_ready,
    input  jm_cfg#(BUILD)::spad_req_t [SPAD_REQUESTERS-1:0] unit_spad_req,
    output logic                      [SPAD_REQUESTERS-1:0] spad_unit_rsp_valid,
    output jm_cfg#(BUILD)::spad_rsp_t [SPAD_REQUESTERS-1:0] spad_unit_rsp
);

  // sizes come from the package functions because jm_cfg parameters in generate bounds
  // fail in Verilator 5.052, and the bound checker compares them with jm_cfg
  localparam int unsigned PORTS = SPAD_REQUESTERS;
  localparam int unsigned BANKS = jm_spad_banks(BUILD);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD)) - $clog2(LINE_BYTES);
  localparam int unsigned INDEX_W = LINE_ADDR_W - BANK_W;
  localparam logic [PORTS-1:0] WRITE_PORTS = (PORTS'(1) << SPAD_DMA_WR) | (PORTS'(1) << SPAD_PP_WR);

  // request side
  logic [PORTS-1:0][BANK_W-1:0] port_bank_s0;
  logic [PORTS-1:0][INDEX_W-1:0] port_index_s0;
  logic [PORTS-1:0] port_partial_s0;
  logic [PORTS-1:0] port_accept_s0;
  logic [PORTS-1:0] port_urgent_s0;
  logic [BANKS-1:0][PORTS-1:0] port_arb_request_s0;
  logic [BANKS-1:0][PORTS-1:0] arb_port_grant_s0;
  logic [PORTS-1:0][BANKS-1:0] arb_port_grant_by_port_s0;

  // crossbar stage
  logic [BANKS-1:0][PORTS-1:0] bank_grant_s1;
  logic [PORTS-1:0][INDEX_W-1:0] port_index_s1;
  logic [PORTS-1:0] port_partial_s1;
  logic [PORTS-1:0][LINE_BYTES-1:0] port_mask_s1;
  logic [PORTS-1:0][LINE_BITS-1:0] port_data_s1;
  logic [BANKS-1:0] xbar_bank_valid_s1;
  logic [BANKS-1:0] xbar_bank_write_s1;
  logic [BANKS-1:0] xbar_bank_partial_s1;
  logic [BANKS-1:0][INDEX_W-1:0] xbar_bank_index_s1;
  logic [BANKS-1:0][LINE_BYTES-1:0] xbar_bank_mask_s1;
  logic [BANKS-1:0][LINE_BITS-1:0] xbar_bank_data_s1;

  // response side
  logic [BANKS-1:0][LINE_BITS-1:0] bank_xbar_data_s3;

  // bank decode
  for (genvar port = 0; port < PORTS; port++) begin : g_decode
    assign port_bank_s0[port] = jm_cfg#(BUILD)::spad_bank_of(unit_spad_req[port].line);
    assign port_index_s0[port] = unit_spad_req[port].line[LINE_ADDR_W-1:BANK_W];
    assign port_partial_s0[port] = WRITE_PORTS[port] && !(&unit_spad_req[port].mask);
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < PORTS; port++) begin
        port_arb_request_s0[bank][port] =
            unit_spad_req_valid[port] && (port_bank_s0[port] == BANK_W'(bank));
      end
    end
  end

  // per-bank arbiters
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_arb
    jm_spad_arb u_arb (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_arb_request(port_arb_request_s0[bank]),
        .port_arb_urgent (port_urgent_s0),
        .port_arb_partial(port_partial_s0),
        .arb_port_grant  (arb_port_grant_s0[bank])
    );
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < PORTS; port++) begin
        arb_port_grant_by_port_s0[port][bank] = arb_port_grant_s0[bank][port];
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_ready
    assign port_accept_s0[port] = |arb_port_grant_by_port_s0[port];
  end

  assign spad_unit_req_ready = port_accept_s0;

  // request age
  for (genvar port = 0; port < PORTS; port++) begin : g_age
    jm_spad_age u_age (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_age_valid (unit_spad_req_valid[port]),
        .port_age_accept(port_accept_s0[port]),
        .age_arb_urgent (port_urgent_s0[port])
    );
  end

  // grant register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_grant_s1 <= '0;
    end else begin
      bank_grant_s1 <= arb_port_grant_s0;
    end
  end

  // accepted payload
  for (genvar port = 0; port < PORTS; port++) begin : g_payload
    always_ff @(posedge clk) begin
      if (port_accept_s0[port]) begin
        port_index_s1[port] <= port_index_s0[port];
      end
    end

    if (WRITE_PORTS[port]) begin : g_write
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_partial_s1[port] <= 1'b0;
        end else if (port_accept_s0[port]) begin
          port_partial_s1[port] <= port_partial_s0[port];
        end
      end

      always_ff @(posedge clk) begin
        if (port_accept_s0[port]) begin
          port_mask_s1[port] <= unit_spad_req[port].mask;
          port_data_s1[port] <= unit_spad_req[port].data;
        end
      end
    end else begin : g_read
      assign port_partial_s1[port] = 1'b0;
      assign port_mask_s1[port] = '0;
      assign port_data_s1[port] = '0;
    end
  end

  // request crossbar
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      xbar_bank_valid_s1[bank] = |bank_grant_s1[bank];
      xbar_bank_write_s1[bank] = |(bank_grant_s1[bank] & WRITE_PORTS);
      xbar_bank_partial_s1[bank] = |(bank_grant_s1[bank] & port_partial_s1);
      xbar_bank_index_s1[bank] = '0;
      xbar_bank_mask_s1[bank] = '0;
      xbar_bank_data_s1[bank] = '0;
      for (int port = 0; port < PORTS; port++) begin
        if (bank_grant_s1[bank][port]) begin
          xbar_bank_index_s1[bank] |= port_index_s1[port];
        end
        if (WRITE_PORTS[port] && bank_grant_s1[bank][port]) begin
          xbar_bank_mask_s1[bank] |= port_mask_s1[port];
          xbar_bank_data_s1[bank] |= port_data_s1[port];
        end
      end
    end
  end

  // banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    jm_spad_bank #(
        .BUILD(BUILD)
    ) u_bank (
        .clk                 (clk),
        .rst_n               (rst_n),
        .xbar_bank_valid_s1  (xbar_bank_valid_s1[bank]),
        .xbar_bank_write_s1  (xbar_bank_write_s1[bank]),
        .xbar_bank_partial_s1(xbar_bank_partial_s1[bank]),
        .xbar_bank_index_s1  (xbar_bank_index_s1[bank]),
        .xbar_bank_mask_s1   (xbar_bank_mask_s1[bank]),
        .xbar_bank_data_s1   (xbar_bank_data_s1[bank]),
        .bank_xbar_data_s3   (bank_xbar_data_s3[bank])
    );
  end

  // read tracking and response crossbar
  for (genvar port = 0; port < PORTS; port++) begin : g_response
    if (WRITE_PORTS[port]) begin : g_none
      assign spad_unit_rsp_valid[port] = 1'b0;
      assign spad_unit_rsp[port] = '0;
    end else begin : g_read
      logic read_s1;
      logic read_s2;
      logic read_s3;
      logic [BANK_W-1:0] bank_s1;
      logic [BANK_W-1:0] bank_s2;
      logic [BANK_W-1:0] bank_s3;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_s1 <= 1'b0;
          read_s2 <= 1'b0;
          read_s3 <= 1'b0;
          spad_unit_rsp_valid[port] <= 1'b0;
        end else begin
          read_s1 <= port_accept_s0[port];
          read_s2 <= read_s1;
          read_s3 <= read_s2;
          spad_unit_rsp_valid[port] <= read_s3;
        end
      end

      always_ff @(posedge clk) begin
        if (port_accept_s0[port]) begin
          bank_s1 <= port_bank_s0[port];
        end
        if (read_s1) begin
          bank_s2 <= bank_s1;
        end
        if (read_s2) begin
          bank_s3 <= bank_s2;
        end
      end

      always_ff @(posedge clk) begin
        if (read_s3) begin
          spad_unit_rsp[port].data <= bank_xbar_data_s3[bank_s3];
        end
      end
    end
  end

endmodule
