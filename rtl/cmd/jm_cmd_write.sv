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

    input  logic                      stop,
    output logic [RECORD_STAGE_W-1:0] drop_count,

    output logic                  rsp_valid,
    output logic [           1:0] rsp_resp,
    output logic [AXI_ADDR_W-1:0] rsp_addr,
    output logic                  busy,
    output logic                  signal_queued,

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

  localparam int unsigned DATA_W = jm_axi_data_bits(BUILD);
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BYTE_LANE_W = $clog2(STRB_W);
  localparam int unsigned PAYLOAD_W = $bits(jm_record_t);
  localparam logic [2:0] RECORD_SIZE = 3'($clog2(RECORD_BYTES));
  localparam logic [2:0] WORD_SIZE = 3'd2;
  localparam int unsigned COUNT_W = $clog2(RECORD_DEPTH + 1);

  typedef struct packed {
    logic signal;
    logic [BYTE_LANE_W-1:0] lane;
    logic [PAYLOAD_W-1:0] payload;
  } beat_t;

  typedef struct packed {
    jm_axi_addr_t aw;
    beat_t beat;
  } write_t;

  write_t request;
  write_t stage_head;
  logic stage_in_ready;
  logic stage_valid;
  logic [$clog2(RECORD_STAGE+1)-1:0] stage_count;
  logic [AXI_ADDR_W-1:0] addr;
  logic fire;
  logic aw_fire;
  logic slot_free;
  logic response;
  logic response_ok;
  logic [COUNT_W-1:0] outstanding_q;
  beat_t w_head;

  /* verilator lint_off UNUSEDSIGNAL */
  // both queues hold at most one entry per outstanding write
  logic addr_in_ready;
  logic addr_valid;
  logic [$clog2(RECORD_DEPTH+2)-1:0] addr_count;
  logic w_in_ready;
  logic [$clog2(RECORD_DEPTH+1)-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // request on its byte lanes
  assign addr = req.signal ? req.mem_addr : cq_base + (AXI_ADDR_W'(req.record.slot) << 3);

  always_comb begin
    request.aw.addr = addr;
    request.aw.len = '0;
    request.aw.size = req.signal ? WORD_SIZE : RECORD_SIZE;
    request.beat.signal = req.signal;
    request.beat.lane = addr[BYTE_LANE_W-1:0];
    request.beat.payload = req.signal ? PAYLOAD_W'(req.value) : PAYLOAD_W'(req.record);
  end

  // stage ahead of the address channel
  assign req_ready = stage_in_ready && !stop;
  assign fire = req_valid && req_ready;

  jm_fifo #(
      .T    (write_t),
      .DEPTH(RECORD_STAGE)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (stop),
      .in_valid (fire),
      .in_ready (stage_in_ready),
      .in_data  (request),
      .out_valid(stage_valid),
      .out_ready(aw_fire),
      .out_data (stage_head),
      .count    (stage_count)
  );

  // Staged records are dropped once a record write has failed, so that no record beyond the
  // three behind the failed one reaches the bus. A signal write never waits behind a record.
  assign drop_count = stop ? RECORD_STAGE_W'(stage_count) : '0;

  // A slot freed by an OKAY response is taken in the same cycle, which keeps one write per
  // cycle going with four outstanding. A failed response frees no slot for the next record.
  assign response = axi_cmd_b_valid && (outstanding_q != '0);
  assign response_ok = response &&
      ((axi_cmd_b.resp == AXI_RESP_OKAY) || (axi_cmd_b.resp == AXI_RESP_EXOKAY));
  assign slot_free = (outstanding_q != COUNT_W'(RECORD_DEPTH)) || response_ok;

  assign cmd_axi_aw_valid = stage_valid && slot_free && !stop;
  assign cmd_axi_aw = stage_head.aw;
  assign aw_fire = cmd_axi_aw_valid && cmd_axi_aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (aw_fire != response) begin
      outstanding_q <= aw_fire ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // write data, taken by the master after its address
  jm_fifo #(
      .T    (beat_t),
      .DEPTH(RECORD_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_fire),
      .in_ready (w_in_ready),
      .in_data  (stage_head.beat),
      .out_valid(cmd_axi_w_valid),
      .out_ready(cmd_axi_w_ready),
      .out_data (w_head),
      .count    (w_count)
  );

  always_comb begin
    cmd_axi_w.last = 1'b1;
    if (w_head.signal) begin
      cmd_axi_w.data = DATA_W'(w_head.payload[31:0]) << (8 * w_head.lane);
      cmd_axi_w.strb = STRB_W'(4'hF) << w_head.lane;
    end else begin
      cmd_axi_w.data = DATA_W'(w_head.payload) << (8 * w_head.lane);
      cmd_axi_w.strb = STRB_W'(8'hFF) << w_head.lane;
    end
  end

  // addresses of the writes in flight, for the error address
  jm_fifo #(
      .T    (logic [AXI_ADDR_W-1:0]),
      .DEPTH(RECORD_DEPTH + 1)
  ) u_addr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_fire),
      .in_ready (addr_in_ready),
      .in_data  (stage_head.aw.addr),
      .out_valid(addr_valid),
      .out_ready(response),
      .out_data (rsp_addr),
      .count    (addr_count)
  );

  // signal write taken and not yet on the address channel, at most one is in flight
  logic signal_queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signal_queued_q <= 1'b0;
    end else begin
      signal_queued_q <= (signal_queued_q || (fire && req.signal)) &&
          !(aw_fire && stage_head.beat.signal) && !stop;
    end
  end

  assign signal_queued = signal_queued_q;

  assign axi_cmd_b_ready = 1'b1;
  assign rsp_valid = response;
  assign rsp_resp = axi_cmd_b.resp;
  assign busy = stage_valid || (outstanding_q != '0) || cmd_axi_w_valid;

endmodule
