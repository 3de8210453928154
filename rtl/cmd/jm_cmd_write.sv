module jm_cmd_write
  import jm_pkg::*;
  import jm_cmd_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input logic [AXI_ADDR_W-1:0] cq_base,

    input  logic           req_valid,
    output logic           req_ready,
    input  jm_cmd_wr_req_t req,

    output logic                  rsp_valid,
    output logic [           1:0] rsp_resp,
    output logic [AXI_ADDR_W-1:0] rsp_addr,
    output logic                  busy,

    output logic                   cmd_axi_aw_valid,
    input  logic                   cmd_axi_aw_ready,
    output jm_axi_addr_t           cmd_axi_aw,
    output logic                   cmd_axi_w_valid,
    input  logic                   cmd_axi_w_ready,
    output jm_cfg#(BUILD)::axi_w_t cmd_axi_w,
    input  logic                   axi_cmd_b_valid,
    output logic                   axi_cmd_b_ready,
    input  jm_axi_b_t              axi_cmd_b
);

  typedef jm_cfg#(BUILD)::axi_w_t axi_w_t;

  localparam int unsigned DATA_W = jm_axi_data_bits(BUILD);
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BYTE_LANE_W = $clog2(STRB_W);
  localparam logic [2:0] RECORD_SIZE = 3'($clog2(RECORD_BYTES));
  localparam logic [2:0] WORD_SIZE = 3'd2;

  localparam int unsigned COUNT_W = $clog2(RECORD_DEPTH + 1);

  logic [COUNT_W-1:0] outstanding_q;
  logic aw_valid_q;
  logic w_valid_q;
  jm_axi_addr_t aw_q;
  axi_w_t w_q;
  logic [AXI_ADDR_W-1:0] addr;
  logic [BYTE_LANE_W-1:0] lane;
  logic fire;
  logic response;

  /* verilator lint_off UNUSEDSIGNAL */
  logic addr_in_ready;
  logic addr_valid;
  logic [$clog2(RECORD_DEPTH+1)-1:0] addr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // a new write waits for both channels of the previous one and for a response slot
  assign req_ready = (!aw_valid_q || cmd_axi_aw_ready) && (!w_valid_q || cmd_axi_w_ready) &&
      (outstanding_q != COUNT_W'(RECORD_DEPTH));
  assign fire = req_valid && req_ready;
  assign response = axi_cmd_b_valid && (outstanding_q != '0);
  assign addr = req.signal ? req.mem_addr : cq_base + (AXI_ADDR_W'(req.record.slot) << 3);
  assign lane = addr[BYTE_LANE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      aw_valid_q    <= 1'b0;
      w_valid_q     <= 1'b0;
    end else begin
      if (cmd_axi_aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (cmd_axi_w_ready) begin
        w_valid_q <= 1'b0;
      end
      if (fire != response) begin
        outstanding_q <= fire ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
      end
      if (fire) begin
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
      end
    end
  end

  // addresses of the writes in flight, for the error address
  jm_fifo #(
      .T    (logic [AXI_ADDR_W-1:0]),
      .DEPTH(RECORD_DEPTH)
  ) u_addr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fire),
      .in_ready (addr_in_ready),
      .in_data  (addr),
      .out_valid(addr_valid),
      .out_ready(response),
      .out_data (rsp_addr),
      .count    (addr_count)
  );

  // single beat placed on its byte lanes
  always_ff @(posedge clk) begin
    if (fire) begin
      aw_q.addr <= addr;
      aw_q.len  <= '0;
      aw_q.size <= req.signal ? WORD_SIZE : RECORD_SIZE;
      w_q.last  <= 1'b1;
      if (req.signal) begin
        w_q.data <= DATA_W'(req.value) << (8 * lane);
        w_q.strb <= STRB_W'(4'hF) << lane;
      end else begin
        w_q.data <= DATA_W'(req.record) << (8 * lane);
        w_q.strb <= STRB_W'(8'hFF) << lane;
      end
    end
  end

  assign cmd_axi_aw_valid = aw_valid_q;
  assign cmd_axi_aw = aw_q;
  assign cmd_axi_w_valid = w_valid_q;
  assign cmd_axi_w = w_q;
  assign axi_cmd_b_ready = 1'b1;
  assign rsp_valid = response;
  assign rsp_resp = axi_cmd_b.resp;
  assign busy = (outstanding_q != '0) || aw_valid_q || w_valid_q;

endmodule
