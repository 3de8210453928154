module jm_axi_mst
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    // command fetch and completion writes
    input  logic                   cmd_axi_ar_valid,
    output logic                   cmd_axi_ar_ready,
    input  jm_axi_addr_t           cmd_axi_ar,
    output logic                   axi_cmd_r_valid,
    input  logic                   axi_cmd_r_ready,
    output jm_cfg#(BUILD)::axi_r_t axi_cmd_r,
    input  logic                   cmd_axi_aw_valid,
    output logic                   cmd_axi_aw_ready,
    input  jm_axi_addr_t           cmd_axi_aw,
    input  logic                   cmd_axi_w_valid,
    output logic                   cmd_axi_w_ready,
    input  jm_cfg#(BUILD)::axi_w_t cmd_axi_w,
    output logic                   axi_cmd_b_valid,
    input  logic                   axi_cmd_b_ready,
    output jm_axi_b_t              axi_cmd_b,

    // DMA traffic
    input  logic                   dma_axi_ar_valid,
    output logic                   dma_axi_ar_ready,
    input  jm_axi_addr_t           dma_axi_ar,
    output logic                   axi_dma_r_valid,
    input  logic                   axi_dma_r_ready,
    output jm_cfg#(BUILD)::axi_r_t axi_dma_r,
    input  logic                   dma_axi_aw_valid,
    output logic                   dma_axi_aw_ready,
    input  jm_axi_addr_t           dma_axi_aw,
    input  logic                   dma_axi_w_valid,
    output logic                   dma_axi_w_ready,
    input  jm_cfg#(BUILD)::axi_w_t dma_axi_w,
    output logic                   axi_dma_b_valid,
    input  logic                   axi_dma_b_ready,
    output jm_axi_b_t              axi_dma_b,

    // memory master
    output logic [                  AXI_ID_W-1:0] m_axi_awid,
    output logic [                AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [                 AXI_LEN_W-1:0] m_axi_awlen,
    output logic [                           2:0] m_axi_awsize,
    output logic [                           1:0] m_axi_awburst,
    output logic [                           3:0] m_axi_awcache,
    output logic [                           2:0] m_axi_awprot,
    output logic                                  m_axi_awvalid,
    input  logic                                  m_axi_awready,
    output logic [jm_cfg#(BUILD)::AXI_DATA_W-1:0] m_axi_wdata,
    output logic [jm_cfg#(BUILD)::AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                  m_axi_wlast,
    output logic                                  m_axi_wvalid,
    input  logic                                  m_axi_wready,
    input  logic [                  AXI_ID_W-1:0] m_axi_bid,
    input  logic [                           1:0] m_axi_bresp,
    input  logic                                  m_axi_bvalid,
    output logic                                  m_axi_bready,
    output logic [                  AXI_ID_W-1:0] m_axi_arid,
    output logic [                AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [                 AXI_LEN_W-1:0] m_axi_arlen,
    output logic [                           2:0] m_axi_arsize,
    output logic [                           1:0] m_axi_arburst,
    output logic [                           3:0] m_axi_arcache,
    output logic [                           2:0] m_axi_arprot,
    output logic                                  m_axi_arvalid,
    input  logic                                  m_axi_arready,
    input  logic [                  AXI_ID_W-1:0] m_axi_rid,
    input  logic [jm_cfg#(BUILD)::AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                           1:0] m_axi_rresp,
    input  logic                                  m_axi_rlast,
    input  logic                                  m_axi_rvalid,
    output logic                                  m_axi_rready
);

  typedef jm_cfg#(BUILD)::axi_r_t axi_r_t;
  typedef jm_cfg#(BUILD)::axi_w_t axi_w_t;

  localparam int unsigned RD_COUNT_W = $clog2(AXI_MAX_READS + 1);
  localparam int unsigned WR_COUNT_W = $clog2(AXI_MAX_WRITES + 1);
  localparam int unsigned OWNER_COUNT_W = $clog2(AXI_MAX_WRITES + 1);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // requester field of an ID
  localparam logic [1:0] SRC_FETCH = AXI_ID_FETCH[AXI_ID_W-1-:2];
  localparam logic [1:0] SRC_DMA_READ = AXI_ID_DMA_READ[AXI_ID_W-1-:2];
  localparam logic [1:0] SRC_RECORD = AXI_ID_RECORD[AXI_ID_W-1-:2];
  localparam logic [1:0] SRC_DMA_WRITE = AXI_ID_DMA_WRITE[AXI_ID_W-1-:2];

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    jm_axi_addr_t request;
  } addr_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_r_t beat;
  } read_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } write_resp_t;

  // read address arbitration
  logic rd_room;
  logic ar_slice_ready;
  logic ar_slice_valid;
  addr_beat_t ar_slice_data;
  addr_beat_t ar_out;
  logic ar_pick_dma;
  logic ar_last_dma_q;
  logic ar_grant;
  logic [RD_COUNT_W-1:0] rd_count_q;
  logic rd_done;

  assign rd_room = (rd_count_q != RD_COUNT_W'(AXI_MAX_READS));
  assign ar_pick_dma = dma_axi_ar_valid && (!cmd_axi_ar_valid || !ar_last_dma_q);
  assign ar_grant = rd_room && ar_slice_ready && (cmd_axi_ar_valid || dma_axi_ar_valid);
  assign cmd_axi_ar_ready = rd_room && ar_slice_ready && !ar_pick_dma;
  assign dma_axi_ar_ready = rd_room && ar_slice_ready && ar_pick_dma;
  assign ar_slice_valid = ar_grant;

  always_comb begin
    ar_slice_data.id = ar_pick_dma ? AXI_ID_DMA_READ : AXI_ID_FETCH;
    ar_slice_data.request = ar_pick_dma ? dma_axi_ar : cmd_axi_ar;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_last_dma_q <= 1'b0;
    end else if (ar_grant) begin
      ar_last_dma_q <= ar_pick_dma;
    end
  end

  jm_axi_slice #(
      .T(addr_beat_t)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_slice_valid),
      .in_ready (ar_slice_ready),
      .in_data  (ar_slice_data),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arid = ar_out.id;
  assign m_axi_araddr = ar_out.request.addr;
  assign m_axi_arlen = ar_out.request.len;
  assign m_axi_arsize = ar_out.request.size;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot = 3'b000;

  // read data return by ID
  logic r_slice_valid;
  logic r_slice_ready;
  read_beat_t r_in;
  read_beat_t r_slice_data;
  logic [1:0] r_source;

  always_comb begin
    r_in.id = m_axi_rid;
    r_in.beat.data = m_axi_rdata;
    r_in.beat.resp = m_axi_rresp;
    r_in.beat.last = m_axi_rlast;
  end

  jm_axi_slice #(
      .T(read_beat_t)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  (r_in),
      .out_valid(r_slice_valid),
      .out_ready(r_slice_ready),
      .out_data (r_slice_data)
  );

  // an ID that no requester owns is consumed and dropped
  assign r_source = r_slice_data.id[AXI_ID_W-1-:2];
  assign axi_cmd_r_valid = r_slice_valid && (r_source == SRC_FETCH);
  assign axi_dma_r_valid = r_slice_valid && (r_source == SRC_DMA_READ);
  assign axi_cmd_r = r_slice_data.beat;
  assign axi_dma_r = r_slice_data.beat;

  always_comb begin
    case (r_source)
      SRC_FETCH: r_slice_ready = axi_cmd_r_ready;
      SRC_DMA_READ: r_slice_ready = axi_dma_r_ready;
      default: r_slice_ready = 1'b1;
    endcase
  end

  assign rd_done = r_slice_valid && r_slice_ready && r_slice_data.beat.last;

  // outstanding read bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q <= '0;
    end else if (ar_grant != rd_done) begin
      rd_count_q <= ar_grant ? rd_count_q + 1'b1 : rd_count_q - 1'b1;
    end
  end

  // write address arbitration
  logic wr_room;
  logic aw_slice_ready;
  logic aw_slice_valid;
  addr_beat_t aw_slice_data;
  addr_beat_t aw_out;
  logic aw_pick_dma;
  logic aw_last_dma_q;
  logic aw_grant;
  logic [WR_COUNT_W-1:0] wr_count_q;
  logic wr_done;
  logic owner_push_ready;

  assign wr_room = (wr_count_q != WR_COUNT_W'(AXI_MAX_WRITES)) && owner_push_ready;
  assign aw_pick_dma = dma_axi_aw_valid && (!cmd_axi_aw_valid || !aw_last_dma_q);
  assign aw_grant = wr_room && aw_slice_ready && (cmd_axi_aw_valid || dma_axi_aw_valid);
  assign cmd_axi_aw_ready = wr_room && aw_slice_ready && !aw_pick_dma;
  assign dma_axi_aw_ready = wr_room && aw_slice_ready && aw_pick_dma;
  assign aw_slice_valid = aw_grant;

  always_comb begin
    aw_slice_data.id = aw_pick_dma ? AXI_ID_DMA_WRITE : AXI_ID_RECORD;
    aw_slice_data.request = aw_pick_dma ? dma_axi_aw : cmd_axi_aw;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_last_dma_q <= 1'b0;
    end else if (aw_grant) begin
      aw_last_dma_q <= aw_pick_dma;
    end
  end

  jm_axi_slice #(
      .T(addr_beat_t)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_slice_valid),
      .in_ready (aw_slice_ready),
      .in_data  (aw_slice_data),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.request.addr;
  assign m_axi_awlen = aw_out.request.len;
  assign m_axi_awsize = aw_out.request.size;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'b000;

  // write data follows the order of granted addresses
  logic owner_valid;
  logic owner_dma;
  logic owner_pop;
  logic w_slice_ready;
  logic w_slice_valid;
  axi_w_t w_slice_data;
  axi_w_t w_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is bounded by the write count, so it is not needed here
  logic [OWNER_COUNT_W-1:0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jm_fifo #(
      .T    (logic),
      .DEPTH(AXI_MAX_WRITES)
  ) u_owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_grant),
      .in_ready (owner_push_ready),
      .in_data  (aw_pick_dma),
      .out_valid(owner_valid),
      .out_ready(owner_pop),
      .out_data (owner_dma),
      .count    (owner_count)
  );

  assign cmd_axi_w_ready = owner_valid && !owner_dma && w_slice_ready;
  assign dma_axi_w_ready = owner_valid && owner_dma && w_slice_ready;
  assign w_slice_valid = owner_valid && w_slice_ready &&
      (owner_dma ? dma_axi_w_valid : cmd_axi_w_valid);
  assign w_slice_data = owner_dma ? dma_axi_w : cmd_axi_w;
  assign owner_pop = w_slice_valid && w_slice_data.last;

  jm_axi_slice #(
      .T(axi_w_t)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_slice_valid),
      .in_ready (w_slice_ready),
      .in_data  (w_slice_data),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // write responses by ID
  logic b_slice_valid;
  logic b_slice_ready;
  write_resp_t b_in;
  write_resp_t b_slice_data;
  logic [1:0] b_source;

  assign b_in.id   = m_axi_bid;
  assign b_in.resp = m_axi_bresp;

  jm_axi_slice #(
      .T(write_resp_t)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (m_axi_bready),
      .in_data  (b_in),
      .out_valid(b_slice_valid),
      .out_ready(b_slice_ready),
      .out_data (b_slice_data)
  );

  assign b_source = b_slice_data.id[AXI_ID_W-1-:2];
  assign axi_cmd_b_valid = b_slice_valid && (b_source == SRC_RECORD);
  assign axi_dma_b_valid = b_slice_valid && (b_source == SRC_DMA_WRITE);
  assign axi_cmd_b.resp = b_slice_data.resp;
  assign axi_dma_b.resp = b_slice_data.resp;

  always_comb begin
    case (b_source)
      SRC_RECORD: b_slice_ready = axi_cmd_b_ready;
      SRC_DMA_WRITE: b_slice_ready = axi_dma_b_ready;
      default: b_slice_ready = 1'b1;
    endcase
  end

  assign wr_done = b_slice_valid && b_slice_ready;

  // outstanding write bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q <= '0;
    end else if (aw_grant != wr_done) begin
      wr_count_q <= aw_grant ? wr_count_q + 1'b1 : wr_count_q - 1'b1;
    end
  end

endmodule
