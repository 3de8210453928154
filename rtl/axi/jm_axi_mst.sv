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

    // bursts requested or granted and not yet shown
    output logic axi_regs_waiting,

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

  // requester field of an ID
  localparam logic [1:0] SRC_FETCH = AXI_ID_FETCH[AXI_ID_W-1-:2];
  localparam logic [1:0] SRC_DMA_READ = AXI_ID_DMA_READ[AXI_ID_W-1-:2];
  localparam logic [1:0] SRC_RECORD = AXI_ID_RECORD[AXI_ID_W-1-:2];
  localparam logic [1:0] SRC_DMA_WRITE = AXI_ID_DMA_WRITE[AXI_ID_W-1-:2];

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_r_t beat;
  } read_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } write_resp_t;

  // read address
  logic rd_room;
  logic ar_grant;
  logic ar_grant_dma;
  logic ar_queued;
  logic [RD_COUNT_W-1:0] rd_count_q;
  logic rd_done;

  assign rd_room = (rd_count_q != RD_COUNT_W'(AXI_MAX_READS));

  jm_axi_addr #(
      .CMD_ID(AXI_ID_FETCH),
      .DMA_ID(AXI_ID_DMA_READ)
  ) u_ar (
      .clk        (clk),
      .rst_n      (rst_n),
      .room       (rd_room),
      .grant      (ar_grant),
      .grant_dma  (ar_grant_dma),
      .queued     (ar_queued),
      .cmd_valid  (cmd_axi_ar_valid),
      .cmd_ready  (cmd_axi_ar_ready),
      .cmd_request(cmd_axi_ar),
      .dma_valid  (dma_axi_ar_valid),
      .dma_ready  (dma_axi_ar_ready),
      .dma_request(dma_axi_ar),
      .m_id       (m_axi_arid),
      .m_addr     (m_axi_araddr),
      .m_len      (m_axi_arlen),
      .m_size     (m_axi_arsize),
      .m_burst    (m_axi_arburst),
      .m_cache    (m_axi_arcache),
      .m_prot     (m_axi_arprot),
      .m_valid    (m_axi_arvalid),
      .m_ready    (m_axi_arready)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // read data is routed by ID, so the read grant needs no owner record
  logic unused_ar_grant;
  assign unused_ar_grant = ar_grant_dma;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // write address
  logic wr_room;
  logic aw_grant;
  logic aw_grant_dma;
  logic aw_queued;
  logic [WR_COUNT_W-1:0] wr_count_q;
  logic wr_done;
  logic owner_push_ready;

  assign wr_room = (wr_count_q != WR_COUNT_W'(AXI_MAX_WRITES)) && owner_push_ready;

  jm_axi_addr #(
      .CMD_ID(AXI_ID_RECORD),
      .DMA_ID(AXI_ID_DMA_WRITE)
  ) u_aw (
      .clk        (clk),
      .rst_n      (rst_n),
      .room       (wr_room),
      .grant      (aw_grant),
      .grant_dma  (aw_grant_dma),
      .queued     (aw_queued),
      .cmd_valid  (cmd_axi_aw_valid),
      .cmd_ready  (cmd_axi_aw_ready),
      .cmd_request(cmd_axi_aw),
      .dma_valid  (dma_axi_aw_valid),
      .dma_ready  (dma_axi_aw_ready),
      .dma_request(dma_axi_aw),
      .m_id       (m_axi_awid),
      .m_addr     (m_axi_awaddr),
      .m_len      (m_axi_awlen),
      .m_size     (m_axi_awsize),
      .m_burst    (m_axi_awburst),
      .m_cache    (m_axi_awcache),
      .m_prot     (m_axi_awprot),
      .m_valid    (m_axi_awvalid),
      .m_ready    (m_axi_awready)
  );

  // Record and signal writes share the command port, so a waiting signal write is reported by
  // the command processor.
  assign axi_regs_waiting = cmd_axi_ar_valid || dma_axi_ar_valid || ar_queued || dma_axi_aw_valid ||
      aw_queued;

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
      .in_data  (aw_grant_dma),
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
