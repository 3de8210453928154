module jm_mxu_top
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    // register slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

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
    output logic                                  m_axi_rready,

    output logic irq
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned ROWS = cfg::ROWS;
  localparam int unsigned COLS = cfg::COLS;

  typedef cfg::spad_req_t spad_req_t;
  typedef cfg::spad_rsp_t spad_rsp_t;
  typedef cfg::axi_w_t axi_w_t;
  typedef cfg::axi_r_t axi_r_t;
  typedef cfg::act_elem_t act_elem_t;
  typedef cfg::row_tag_t row_tag_t;
  typedef cfg::wt_row_t wt_row_t;
  typedef cfg::b_scale_t b_scale_t;
  typedef cfg::psum_t psum_t;
  typedef cfg::acc_upd_t acc_upd_t;
  typedef cfg::drain_row_t drain_row_t;

  // reset release
  logic rst_sync_n;

  // registers and command processor
  jm_regs_cmd_t regs_cmd_ctrl;
  jm_cmd_regs_t cmd_regs_status;
  logic feed_regs_row_launch;
  logic regs_dma_hold;
  logic axi_regs_waiting;

  // command fetch and completion writes
  logic cmd_axi_ar_valid;
  logic cmd_axi_ar_ready;
  jm_axi_addr_t cmd_axi_ar;
  logic axi_cmd_r_valid;
  logic axi_cmd_r_ready;
  axi_r_t axi_cmd_r;
  logic cmd_axi_aw_valid;
  logic cmd_axi_aw_ready;
  jm_axi_addr_t cmd_axi_aw;
  logic cmd_axi_w_valid;
  logic cmd_axi_w_ready;
  axi_w_t cmd_axi_w;
  logic axi_cmd_b_valid;
  logic axi_cmd_b_ready;
  jm_axi_b_t axi_cmd_b;

  // DMA memory traffic
  logic dma_axi_ar_valid;
  logic dma_axi_ar_ready;
  jm_axi_addr_t dma_axi_ar;
  logic axi_dma_r_valid;
  logic axi_dma_r_ready;
  axi_r_t axi_dma_r;
  logic dma_axi_aw_valid;
  logic dma_axi_aw_ready;
  jm_axi_addr_t dma_axi_aw;
  logic dma_axi_w_valid;
  logic dma_axi_w_ready;
  axi_w_t dma_axi_w;
  logic axi_dma_b_valid;
  logic axi_dma_b_ready;
  jm_axi_b_t axi_dma_b;

  // dispatch and completion
  logic cmd_dma_desc_valid;
  logic cmd_dma_desc_ready;
  jm_dma_desc_t cmd_dma_desc;
  logic dma_cmd_done_valid;
  jm_done_t dma_cmd_done;
  logic cmd_seq_mm_valid;
  logic cmd_seq_mm_ready;
  jm_mm_desc_t cmd_seq_mm;
  logic seq_cmd_done_valid;
  jm_done_t seq_cmd_done;
  logic cmd_eng_abort;
  logic dma_cmd_idle;
  logic seq_cmd_idle;

  // region scoreboard
  logic cmd_sb_reg_valid;
  logic sb_cmd_reg_ready;
  logic [CMD_ID_W-1:0] cmd_sb_reg_id;
  logic [jm_cmd_pkg::REGION_W-1:0] cmd_sb_reg_region;
  logic cmd_sb_reg_used;
  logic cmd_sb_reg_write;
  logic [SPAD_ADDR_W-1:0] cmd_sb_reg_base;
  logic [SPAD_ADDR_W:0] cmd_sb_reg_end;
  logic cmd_sb_reg_last;
  logic cmd_sb_oldest_valid;
  logic [CMD_ID_W-1:0] cmd_sb_oldest_id;
  logic [jm_cmd_pkg::SB_RELEASES-1:0] cmd_sb_release_valid;
  logic [jm_cmd_pkg::SB_RELEASES-1:0][CMD_ID_W-1:0] cmd_sb_release_id;
  logic cmd_sb_flush_valid;
  logic [jm_cmd_pkg::RETIRE_DEPTH-1:0] cmd_sb_flush_ids;
  logic [jm_cmd_pkg::RETIRE_DEPTH-1:0] sb_cmd_granted;
  logic sb_cmd_idle;

  // scoreboard releases, whole commands from the command processor and regions from the units
  localparam int unsigned CMD_RELEASES = jm_cmd_pkg::SB_RELEASES;
  localparam int unsigned SB_RELEASES = jm_cmd_pkg::SB_RELEASE_PORTS;
  jm_release_t [SEQ_RELEASES-1:0] seq_sb_release;
  jm_release_t [DMA_RELEASES-1:0] dma_sb_release;
  logic [SB_RELEASES-1:0] unit_sb_release_valid;
  logic [SB_RELEASES-1:0][CMD_ID_W-1:0] unit_sb_release_id;
  logic [SB_RELEASES-1:0] unit_sb_release_all;
  logic [SB_RELEASES-1:0][jm_cmd_pkg::REGION_W-1:0] unit_sb_release_region;

  // sequencer DMA queue
  logic seq_dma_desc_valid;
  logic seq_dma_desc_ready;
  jm_dma_desc_t seq_dma_desc;
  logic dma_seq_done_valid;
  jm_done_t dma_seq_done;

  // scratchpad requesters, indexed by jm_spad_port_e
  logic [SPAD_REQUESTERS-1:0] unit_spad_req_valid;
  logic [SPAD_REQUESTERS-1:0] spad_unit_req_ready;
  spad_req_t [SPAD_REQUESTERS-1:0] unit_spad_req;
  logic [SPAD_REQUESTERS-1:0] spad_unit_rsp_valid;
  spad_rsp_t [SPAD_REQUESTERS-1:0] spad_unit_rsp;

  // sequencer to feeder, accumulator and post-processor
  logic seq_feed_pass_valid;
  logic seq_feed_pass_ready;
  jm_pass_t seq_feed_pass;
  logic feed_seq_idle;
  logic feed_seq_wt_loaded;
  logic seq_acc_take_valid;
  logic seq_acc_take_half;
  logic [ACC_HALVES-1:0] acc_seq_owned;
  logic seq_acc_drain_valid;
  logic seq_acc_drain_ready;
  jm_drain_t seq_acc_drain;
  logic acc_seq_idle;
  logic seq_vpu_drain_valid;
  logic seq_vpu_drain_ready;
  jm_drain_t seq_vpu_drain;
  logic vpu_seq_done_valid;
  logic vpu_seq_row_done;
  logic vpu_seq_idle;
  logic cmd_vpu_pp_valid;
  logic cmd_vpu_pp_ready;
  jm_pp_desc_t cmd_vpu_pp;
  logic vpu_cmd_done_valid;
  jm_done_t vpu_cmd_done;

  // array path
  act_elem_t [ROWS-1:0] feed_array_act;
  row_tag_t feed_array_tag;
  wt_row_t feed_array_wt;
  b_scale_t feed_colred_bscale;
  psum_t [COLS-1:0] array_colred_psum;
  acc_upd_t [COLS-1:0] colred_acc_upd;

  // drain path
  logic acc_vpu_row_valid;
  logic acc_vpu_row_ready;
  drain_row_t acc_vpu_row;

  jm_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  jm_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .regs_cmd_ctrl       (regs_cmd_ctrl),
      .cmd_regs_status     (cmd_regs_status),
      .regs_dma_hold       (regs_dma_hold),
      .axi_regs_waiting    (axi_regs_waiting),
      .feed_regs_row_launch(feed_regs_row_launch),
      .regs_top_irq        (irq)
  );

  jm_cmd #(
      .BUILD(BUILD)
  ) u_cmd (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .regs_cmd_ctrl       (regs_cmd_ctrl),
      .cmd_regs_status     (cmd_regs_status),
      .cmd_axi_ar_valid    (cmd_axi_ar_valid),
      .cmd_axi_ar_ready    (cmd_axi_ar_ready),
      .cmd_axi_ar          (cmd_axi_ar),
      .axi_cmd_r_valid     (axi_cmd_r_valid),
      .axi_cmd_r_ready     (axi_cmd_r_ready),
      .axi_cmd_r           (axi_cmd_r),
      .cmd_axi_aw_valid    (cmd_axi_aw_valid),
      .cmd_axi_aw_ready    (cmd_axi_aw_ready),
      .cmd_axi_aw          (cmd_axi_aw),
      .cmd_axi_w_valid     (cmd_axi_w_valid),
      .cmd_axi_w_ready     (cmd_axi_w_ready),
      .cmd_axi_w           (cmd_axi_w),
      .axi_cmd_b_valid     (axi_cmd_b_valid),
      .axi_cmd_b_ready     (axi_cmd_b_ready),
      .axi_cmd_b           (axi_cmd_b),
      .cmd_dma_desc_valid  (cmd_dma_desc_valid),
      .cmd_dma_desc_ready  (cmd_dma_desc_ready),
      .cmd_dma_desc        (cmd_dma_desc),
      .dma_cmd_done_valid  (dma_cmd_done_valid),
      .dma_cmd_done        (dma_cmd_done),
      .cmd_seq_mm_valid    (cmd_seq_mm_valid),
      .cmd_seq_mm_ready    (cmd_seq_mm_ready),
      .cmd_seq_mm          (cmd_seq_mm),
      .seq_cmd_done_valid  (seq_cmd_done_valid),
      .seq_cmd_done        (seq_cmd_done),
      .cmd_vpu_pp_valid    (cmd_vpu_pp_valid),
      .cmd_vpu_pp_ready    (cmd_vpu_pp_ready),
      .cmd_vpu_pp          (cmd_vpu_pp),
      .vpu_cmd_done_valid  (vpu_cmd_done_valid),
      .vpu_cmd_done        (vpu_cmd_done),
      .cmd_eng_abort       (cmd_eng_abort),
      .dma_cmd_idle        (dma_cmd_idle),
      .seq_cmd_idle        (seq_cmd_idle),
      .cmd_sb_reg_valid    (cmd_sb_reg_valid),
      .sb_cmd_reg_ready    (sb_cmd_reg_ready),
      .cmd_sb_reg_id       (cmd_sb_reg_id),
      .cmd_sb_reg_region   (cmd_sb_reg_region),
      .cmd_sb_reg_used     (cmd_sb_reg_used),
      .cmd_sb_reg_write    (cmd_sb_reg_write),
      .cmd_sb_reg_base     (cmd_sb_reg_base),
      .cmd_sb_reg_end      (cmd_sb_reg_end),
      .cmd_sb_reg_last     (cmd_sb_reg_last),
      .cmd_sb_oldest_valid (cmd_sb_oldest_valid),
      .cmd_sb_oldest_id    (cmd_sb_oldest_id),
      .cmd_sb_release_valid(cmd_sb_release_valid),
      .cmd_sb_release_id   (cmd_sb_release_id),
      .cmd_sb_flush_valid  (cmd_sb_flush_valid),
      .cmd_sb_flush_ids    (cmd_sb_flush_ids),
      .sb_cmd_granted      (sb_cmd_granted),
      .sb_cmd_idle         (sb_cmd_idle)
  );

  // every release and the flush come from flops in jm_cmd, jm_seq_release and jm_dma
  always_comb begin
    unit_sb_release_valid = '0;
    unit_sb_release_id = '0;
    unit_sb_release_all = '0;
    unit_sb_release_region = '0;
    for (int i = 0; i < CMD_RELEASES; i++) begin
      unit_sb_release_valid[i] = cmd_sb_release_valid[i];
      unit_sb_release_id[i] = cmd_sb_release_id[i];
      unit_sb_release_all[i] = 1'b1;
    end
    for (int i = 0; i < SEQ_RELEASES; i++) begin
      unit_sb_release_valid[CMD_RELEASES+i] = seq_sb_release[i].valid;
      unit_sb_release_id[CMD_RELEASES+i] = seq_sb_release[i].id;
      unit_sb_release_region[CMD_RELEASES+i] = seq_sb_release[i].region;
    end
    for (int i = 0; i < DMA_RELEASES; i++) begin
      unit_sb_release_valid[CMD_RELEASES+SEQ_RELEASES+i] = dma_sb_release[i].valid;
      unit_sb_release_id[CMD_RELEASES+SEQ_RELEASES+i] = dma_sb_release[i].id;
      unit_sb_release_region[CMD_RELEASES+SEQ_RELEASES+i] = dma_sb_release[i].region;
    end
  end

  jm_sb #(
      .ENTRIES (jm_cmd_pkg::SB_ENTRIES),
      .RESERVED(jm_cmd_pkg::SB_RESERVED),
      .ID_W    (CMD_ID_W),
      .REGION_W(jm_cmd_pkg::REGION_W),
      .ADDR_W  (SPAD_ADDR_W),
      .RELEASES(SB_RELEASES)
  ) u_sb (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .cmd_sb_reg_valid      (cmd_sb_reg_valid),
      .sb_cmd_reg_ready      (sb_cmd_reg_ready),
      .cmd_sb_reg_id         (cmd_sb_reg_id),
      .cmd_sb_reg_region     (cmd_sb_reg_region),
      .cmd_sb_reg_used       (cmd_sb_reg_used),
      .cmd_sb_reg_write      (cmd_sb_reg_write),
      .cmd_sb_reg_base       (cmd_sb_reg_base),
      .cmd_sb_reg_end        (cmd_sb_reg_end),
      .cmd_sb_reg_last       (cmd_sb_reg_last),
      .cmd_sb_oldest_valid   (cmd_sb_oldest_valid),
      .cmd_sb_oldest_id      (cmd_sb_oldest_id),
      .unit_sb_release_valid (unit_sb_release_valid),
      .unit_sb_release_id    (unit_sb_release_id),
      .unit_sb_release_all   (unit_sb_release_all),
      .unit_sb_release_region(unit_sb_release_region),
      .cmd_sb_flush_valid    (cmd_sb_flush_valid),
      .cmd_sb_flush_ids      (cmd_sb_flush_ids),
      .sb_cmd_granted        (sb_cmd_granted),
      .sb_cmd_idle           (sb_cmd_idle)
  );

  jm_axi_mst #(
      .BUILD(BUILD)
  ) u_axi_mst (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cmd_axi_ar_valid(cmd_axi_ar_valid),
      .cmd_axi_ar_ready(cmd_axi_ar_ready),
      .cmd_axi_ar      (cmd_axi_ar),
      .axi_cmd_r_valid (axi_cmd_r_valid),
      .axi_cmd_r_ready (axi_cmd_r_ready),
      .axi_cmd_r       (axi_cmd_r),
      .cmd_axi_aw_valid(cmd_axi_aw_valid),
      .cmd_axi_aw_ready(cmd_axi_aw_ready),
      .cmd_axi_aw      (cmd_axi_aw),
      .cmd_axi_w_valid (cmd_axi_w_valid),
      .cmd_axi_w_ready (cmd_axi_w_ready),
      .cmd_axi_w       (cmd_axi_w),
      .axi_cmd_b_valid (axi_cmd_b_valid),
      .axi_cmd_b_ready (axi_cmd_b_ready),
      .axi_cmd_b       (axi_cmd_b),
      .dma_axi_ar_valid(dma_axi_ar_valid),
      .dma_axi_ar_ready(dma_axi_ar_ready),
      .dma_axi_ar      (dma_axi_ar),
      .axi_dma_r_valid (axi_dma_r_valid),
      .axi_dma_r_ready (axi_dma_r_ready),
      .axi_dma_r       (axi_dma_r),
      .dma_axi_aw_valid(dma_axi_aw_valid),
      .dma_axi_aw_ready(dma_axi_aw_ready),
      .dma_axi_aw      (dma_axi_aw),
      .dma_axi_w_valid (dma_axi_w_valid),
      .dma_axi_w_ready (dma_axi_w_ready),
      .dma_axi_w       (dma_axi_w),
      .axi_dma_b_valid (axi_dma_b_valid),
      .axi_dma_b_ready (axi_dma_b_ready),
      .axi_dma_b       (axi_dma_b),
      .axi_regs_waiting(axi_regs_waiting),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  jm_dma #(
      .BUILD(BUILD)
  ) u_dma (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cmd_dma_desc_valid (cmd_dma_desc_valid),
      .cmd_dma_desc_ready (cmd_dma_desc_ready),
      .cmd_dma_desc       (cmd_dma_desc),
      .dma_cmd_done_valid (dma_cmd_done_valid),
      .dma_cmd_done       (dma_cmd_done),
      .seq_dma_desc_valid (seq_dma_desc_valid),
      .seq_dma_desc_ready (seq_dma_desc_ready),
      .seq_dma_desc       (seq_dma_desc),
      .dma_seq_done_valid (dma_seq_done_valid),
      .dma_seq_done       (dma_seq_done),
      .cmd_eng_abort      (cmd_eng_abort),
      .regs_dma_hold      (regs_dma_hold),
      .dma_cmd_idle       (dma_cmd_idle),
      .dma_sb_release     (dma_sb_release),
      .dma_axi_ar_valid   (dma_axi_ar_valid),
      .dma_axi_ar_ready   (dma_axi_ar_ready),
      .dma_axi_ar         (dma_axi_ar),
      .axi_dma_r_valid    (axi_dma_r_valid),
      .axi_dma_r_ready    (axi_dma_r_ready),
      .axi_dma_r          (axi_dma_r),
      .dma_axi_aw_valid   (dma_axi_aw_valid),
      .dma_axi_aw_ready   (dma_axi_aw_ready),
      .dma_axi_aw         (dma_axi_aw),
      .dma_axi_w_valid    (dma_axi_w_valid),
      .dma_axi_w_ready    (dma_axi_w_ready),
      .dma_axi_w          (dma_axi_w),
      .axi_dma_b_valid    (axi_dma_b_valid),
      .axi_dma_b_ready    (axi_dma_b_ready),
      .axi_dma_b          (axi_dma_b),
      .dma_spad_wr_valid  (unit_spad_req_valid[SPAD_DMA_WR]),
      .spad_dma_wr_ready  (spad_unit_req_ready[SPAD_DMA_WR]),
      .dma_spad_wr        (unit_spad_req[SPAD_DMA_WR]),
      .dma_spad_rd_valid  (unit_spad_req_valid[SPAD_DMA_RD]),
      .spad_dma_rd_ready  (spad_unit_req_ready[SPAD_DMA_RD]),
      .dma_spad_rd        (unit_spad_req[SPAD_DMA_RD]),
      .spad_dma_data_valid(spad_unit_rsp_valid[SPAD_DMA_RD]),
      .spad_dma_data      (spad_unit_rsp[SPAD_DMA_RD])
  );

  jm_spad #(
      .BUILD(BUILD)
  ) u_spad (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .unit_spad_req_valid(unit_spad_req_valid),
      .spad_unit_req_ready(spad_unit_req_ready),
      .unit_spad_req      (unit_spad_req),
      .spad_unit_rsp_valid(spad_unit_rsp_valid),
      .spad_unit_rsp      (spad_unit_rsp)
  );

  jm_seq #(
      .BUILD(BUILD)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cmd_seq_mm_valid   (cmd_seq_mm_valid),
      .cmd_seq_mm_ready   (cmd_seq_mm_ready),
      .cmd_seq_mm         (cmd_seq_mm),
      .seq_cmd_done_valid (seq_cmd_done_valid),
      .seq_cmd_done       (seq_cmd_done),
      .cmd_eng_abort      (cmd_eng_abort),
      .seq_cmd_idle       (seq_cmd_idle),
      .seq_dma_desc_valid (seq_dma_desc_valid),
      .seq_dma_desc_ready (seq_dma_desc_ready),
      .seq_dma_desc       (seq_dma_desc),
      .dma_seq_done_valid (dma_seq_done_valid),
      .dma_seq_done       (dma_seq_done),
      .seq_feed_pass_valid(seq_feed_pass_valid),
      .seq_feed_pass_ready(seq_feed_pass_ready),
      .seq_feed_pass      (seq_feed_pass),
      .feed_seq_idle      (feed_seq_idle),
      .feed_seq_row_launch(feed_regs_row_launch),
      .feed_seq_wt_loaded (feed_seq_wt_loaded),
      .seq_sb_release     (seq_sb_release),
      .seq_acc_take_valid (seq_acc_take_valid),
      .seq_acc_take_half  (seq_acc_take_half),
      .acc_seq_owned      (acc_seq_owned),
      .seq_acc_drain_valid(seq_acc_drain_valid),
      .seq_acc_drain_ready(seq_acc_drain_ready),
      .seq_acc_drain      (seq_acc_drain),
      .acc_seq_idle       (acc_seq_idle),
      .seq_vpu_drain_valid(seq_vpu_drain_valid),
      .seq_vpu_drain_ready(seq_vpu_drain_ready),
      .seq_vpu_drain      (seq_vpu_drain),
      .vpu_seq_done_valid (vpu_seq_done_valid),
      .vpu_seq_row_done   (vpu_seq_row_done),
      .vpu_seq_idle       (vpu_seq_idle)
  );

  jm_feed #(
      .BUILD(BUILD)
  ) u_feed (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .cmd_eng_abort        (cmd_eng_abort),
      .seq_feed_pass_valid  (seq_feed_pass_valid),
      .seq_feed_pass_ready  (seq_feed_pass_ready),
      .seq_feed_pass        (seq_feed_pass),
      .feed_seq_idle        (feed_seq_idle),
      .feed_seq_wt_loaded   (feed_seq_wt_loaded),
      .feed_spad_act_valid  (unit_spad_req_valid[SPAD_FEED_ACT]),
      .spad_feed_act_ready  (spad_unit_req_ready[SPAD_FEED_ACT]),
      .feed_spad_act        (unit_spad_req[SPAD_FEED_ACT]),
      .spad_feed_act_valid  (spad_unit_rsp_valid[SPAD_FEED_ACT]),
      .spad_feed_act        (spad_unit_rsp[SPAD_FEED_ACT]),
      .feed_spad_wt_valid   (unit_spad_req_valid[SPAD_FEED_WT]),
      .spad_feed_wt_ready   (spad_unit_req_ready[SPAD_FEED_WT]),
      .feed_spad_wt         (unit_spad_req[SPAD_FEED_WT]),
      .spad_feed_wt_valid   (spad_unit_rsp_valid[SPAD_FEED_WT]),
      .spad_feed_wt         (spad_unit_rsp[SPAD_FEED_WT]),
      .feed_spad_scale_valid(unit_spad_req_valid[SPAD_FEED_SCALE]),
      .spad_feed_scale_ready(spad_unit_req_ready[SPAD_FEED_SCALE]),
      .feed_spad_scale      (unit_spad_req[SPAD_FEED_SCALE]),
      .spad_feed_scale_valid(spad_unit_rsp_valid[SPAD_FEED_SCALE]),
      .spad_feed_scale      (spad_unit_rsp[SPAD_FEED_SCALE]),
      .feed_array_act       (feed_array_act),
      .feed_array_tag       (feed_array_tag),
      .feed_array_wt        (feed_array_wt),
      .feed_colred_bscale   (feed_colred_bscale),
      .feed_regs_row_launch (feed_regs_row_launch)
  );

  jm_pe_array #(
      .BUILD(BUILD)
  ) u_pe_array (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .feed_array_act   (feed_array_act),
      .feed_array_tag   (feed_array_tag),
      .feed_array_wt    (feed_array_wt),
      .array_colred_psum(array_colred_psum)
  );

  jm_colred #(
      .BUILD(BUILD)
  ) u_colred (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .array_colred_psum (array_colred_psum),
      .feed_colred_bscale(feed_colred_bscale),
      .colred_acc_upd    (colred_acc_upd)
  );

  jm_acc #(
      .BUILD(BUILD)
  ) u_acc (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cmd_eng_abort      (cmd_eng_abort),
      .colred_acc_upd     (colred_acc_upd),
      .seq_acc_take_valid (seq_acc_take_valid),
      .seq_acc_take_half  (seq_acc_take_half),
      .acc_seq_owned      (acc_seq_owned),
      .seq_acc_drain_valid(seq_acc_drain_valid),
      .seq_acc_drain_ready(seq_acc_drain_ready),
      .seq_acc_drain      (seq_acc_drain),
      .acc_seq_idle       (acc_seq_idle),
      .acc_vpu_row_valid  (acc_vpu_row_valid),
      .acc_vpu_row_ready  (acc_vpu_row_ready),
      .acc_vpu_row        (acc_vpu_row)
  );

  jm_vpu #(
      .BUILD(BUILD)
  ) u_vpu (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cmd_eng_abort      (cmd_eng_abort),
      .seq_vpu_drain_valid(seq_vpu_drain_valid),
      .seq_vpu_drain_ready(seq_vpu_drain_ready),
      .seq_vpu_drain      (seq_vpu_drain),
      .vpu_seq_done_valid (vpu_seq_done_valid),
      .vpu_seq_row_done   (vpu_seq_row_done),
      .vpu_seq_idle       (vpu_seq_idle),
      .cmd_vpu_pp_valid   (cmd_vpu_pp_valid),
      .cmd_vpu_pp_ready   (cmd_vpu_pp_ready),
      .cmd_vpu_pp         (cmd_vpu_pp),
      .vpu_cmd_done_valid (vpu_cmd_done_valid),
      .vpu_cmd_done       (vpu_cmd_done),
      .acc_vpu_row_valid  (acc_vpu_row_valid),
      .acc_vpu_row_ready  (acc_vpu_row_ready),
      .acc_vpu_row        (acc_vpu_row),
      .vpu_spad_rd_valid  (unit_spad_req_valid[SPAD_PP_RD]),
      .spad_vpu_rd_ready  (spad_unit_req_ready[SPAD_PP_RD]),
      .vpu_spad_rd        (unit_spad_req[SPAD_PP_RD]),
      .spad_vpu_data_valid(spad_unit_rsp_valid[SPAD_PP_RD]),
      .spad_vpu_data      (spad_unit_rsp[SPAD_PP_RD]),
      .vpu_spad_wr_valid  (unit_spad_req_valid[SPAD_PP_WR]),
      .spad_vpu_wr_ready  (spad_unit_req_ready[SPAD_PP_WR]),
      .vpu_spad_wr        (unit_spad_req[SPAD_PP_WR])
  );

endmodule
