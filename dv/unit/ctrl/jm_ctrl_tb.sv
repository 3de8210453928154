module jm_ctrl_tb
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
);

  typedef jm_cfg#(BUILD)::axi_r_t axi_r_t;
  typedef jm_cfg#(BUILD)::axi_w_t axi_w_t;

  localparam int unsigned DATA_W = jm_axi_data_bits(BUILD);
  localparam int unsigned SPAD_BYTES = jm_spad_bytes(BUILD);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam longint unsigned WATCHDOG_CYCLES = 400000;
  localparam longint unsigned RING_BASE = 48'h0001_2345_6000;
  localparam longint unsigned CQ_BASE = 48'h0000_0002_0008;

  logic clk = 1'b0;
  // reset falls at time 0, so that the asynchronous flops see an edge before the first clock
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  always #1 clk = ~clk;

  // register port
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic irq;

  // memory port
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // internal channels
  jm_regs_cmd_t regs_cmd_ctrl;
  jm_cmd_regs_t cmd_regs_status;
  logic feed_regs_row_launch;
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
  logic cmd_vpu_pp_valid;
  logic cmd_vpu_pp_ready;
  jm_pp_desc_t cmd_vpu_pp;
  logic vpu_cmd_done_valid;
  jm_done_t vpu_cmd_done;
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

  logic regs_dma_hold;
  logic axi_regs_waiting;

  assign feed_regs_row_launch = 1'b0;

  jm_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (3'b000),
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
      .s_axil_arprot       (3'b000),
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
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_cmd_ctrl     (regs_cmd_ctrl),
      .cmd_regs_status   (cmd_regs_status),
      .cmd_axi_ar_valid  (cmd_axi_ar_valid),
      .cmd_axi_ar_ready  (cmd_axi_ar_ready),
      .cmd_axi_ar        (cmd_axi_ar),
      .axi_cmd_r_valid   (axi_cmd_r_valid),
      .axi_cmd_r_ready   (axi_cmd_r_ready),
      .axi_cmd_r         (axi_cmd_r),
      .cmd_axi_aw_valid  (cmd_axi_aw_valid),
      .cmd_axi_aw_ready  (cmd_axi_aw_ready),
      .cmd_axi_aw        (cmd_axi_aw),
      .cmd_axi_w_valid   (cmd_axi_w_valid),
      .cmd_axi_w_ready   (cmd_axi_w_ready),
      .cmd_axi_w         (cmd_axi_w),
      .axi_cmd_b_valid   (axi_cmd_b_valid),
      .axi_cmd_b_ready   (axi_cmd_b_ready),
      .axi_cmd_b         (axi_cmd_b),
      .cmd_dma_desc_valid(cmd_dma_desc_valid),
      .cmd_dma_desc_ready(cmd_dma_desc_ready),
      .cmd_dma_desc      (cmd_dma_desc),
      .dma_cmd_done_valid(dma_cmd_done_valid),
      .dma_cmd_done      (dma_cmd_done),
      .cmd_seq_mm_valid  (cmd_seq_mm_valid),
      .cmd_seq_mm_ready  (cmd_seq_mm_ready),
      .cmd_seq_mm        (cmd_seq_mm),
      .seq_cmd_done_valid(seq_cmd_done_valid),
      .seq_cmd_done      (seq_cmd_done),
      .cmd_vpu_pp_valid  (cmd_vpu_pp_valid),
      .cmd_vpu_pp_ready  (cmd_vpu_pp_ready),
      .cmd_vpu_pp        (cmd_vpu_pp),
      .vpu_cmd_done_valid(vpu_cmd_done_valid),
      .vpu_cmd_done      (vpu_cmd_done),
      .cmd_eng_abort     (cmd_eng_abort),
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

  jm_sb #(
      .ENTRIES (jm_cmd_pkg::SB_ENTRIES),
      .RESERVED(jm_cmd_pkg::SB_RESERVED),
      .ID_W    (CMD_ID_W),
      .REGION_W(jm_cmd_pkg::REGION_W),
      .ADDR_W  (SPAD_ADDR_W),
      .RELEASES(jm_cmd_pkg::SB_RELEASES)
  ) u_sb (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .unit_sb_release_valid (cmd_sb_release_valid),
      .unit_sb_release_id    (cmd_sb_release_id),
      .unit_sb_release_all   ('1),
      .unit_sb_release_region('0),
      .cmd_sb_flush_valid    (cmd_sb_flush_valid),
      .cmd_sb_flush_ids      (cmd_sb_flush_ids),
      .sb_cmd_granted        (sb_cmd_granted),
      .sb_cmd_idle           (sb_cmd_idle)
  );

  jm_axi_mst #(
      .BUILD(BUILD)
  ) u_axi_mst (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .axi_regs_waiting(axi_regs_waiting),
      .axi_dma_b_valid (axi_dma_b_valid),
      .axi_dma_b_ready (axi_dma_b_ready),
      .axi_dma_b       (axi_dma_b),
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

  jm_ctrl_tb_mem #(
      .DATA_W(DATA_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  jm_ctrl_tb_dma #(
      .BUILD(BUILD)
  ) u_dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_dma_desc_valid(cmd_dma_desc_valid),
      .cmd_dma_desc_ready(cmd_dma_desc_ready),
      .cmd_dma_desc      (cmd_dma_desc),
      .dma_cmd_done_valid(dma_cmd_done_valid),
      .dma_cmd_done      (dma_cmd_done),
      .cmd_eng_abort     (cmd_eng_abort),
      .regs_dma_hold     (regs_dma_hold),
      .dma_cmd_idle      (dma_cmd_idle),
      .dma_axi_ar_valid  (dma_axi_ar_valid),
      .dma_axi_ar_ready  (dma_axi_ar_ready),
      .dma_axi_ar        (dma_axi_ar),
      .axi_dma_r_valid   (axi_dma_r_valid),
      .axi_dma_r_ready   (axi_dma_r_ready),
      .axi_dma_r         (axi_dma_r),
      .dma_axi_aw_valid  (dma_axi_aw_valid),
      .dma_axi_aw_ready  (dma_axi_aw_ready),
      .dma_axi_aw        (dma_axi_aw),
      .dma_axi_w_valid   (dma_axi_w_valid),
      .dma_axi_w_ready   (dma_axi_w_ready),
      .dma_axi_w         (dma_axi_w),
      .axi_dma_b_valid   (axi_dma_b_valid),
      .axi_dma_b_ready   (axi_dma_b_ready),
      .axi_dma_b         (axi_dma_b)
  );

  jm_ctrl_tb_engine #(
      .desc_t(jm_mm_desc_t)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_eng_valid     (cmd_seq_mm_valid),
      .cmd_eng_ready     (cmd_seq_mm_ready),
      .cmd_eng_desc      (cmd_seq_mm),
      .eng_cmd_done_valid(seq_cmd_done_valid),
      .eng_cmd_done      (seq_cmd_done),
      .cmd_eng_abort     (cmd_eng_abort),
      .eng_cmd_idle      (seq_cmd_idle)
  );

  jm_ctrl_tb_engine #(
      .desc_t(jm_pp_desc_t)
  ) u_pp (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_eng_valid     (cmd_vpu_pp_valid),
      .cmd_eng_ready     (cmd_vpu_pp_ready),
      .cmd_eng_desc      (cmd_vpu_pp),
      .eng_cmd_done_valid(vpu_cmd_done_valid),
      .eng_cmd_done      (vpu_cmd_done),
      .cmd_eng_abort     (cmd_eng_abort),
      .eng_cmd_idle      ()
  );

  // watchdog
  longint unsigned cycles = 0;
  int unsigned failures = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $display("  head %0d tail %0d fetch %0d state %0d stop %0d queue %0d granted %b dec %0d",
               u_cmd.ctl.head, regs_cmd_ctrl.tail, u_cmd.fetch_slot, u_cmd.ctl.state, u_cmd.ctl.stop,
               u_cmd.rq_count, sb_cmd_granted, u_cmd.dec_valid);
      $display("  axil aw %0d/%0d w %0d/%0d b %0d/%0d ar %0d/%0d r %0d/%0d", s_axil_awvalid,
               s_axil_awready, s_axil_wvalid, s_axil_wready, s_axil_bvalid, s_axil_bready,
               s_axil_arvalid, s_axil_arready, s_axil_rvalid, s_axil_rready);
      $display("  outstanding %0d buffer %0d reserved %0d enable %0d", u_cmd.fetch_outstanding,
               u_cmd.fetch_valid, u_cmd.u_fetch.reserved_q, regs_cmd_ctrl.enable);
      $fatal(1);
    end
  end

  bit trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && u_cmd.fetch_valid && u_cmd.fetch_ready) begin
      $display("%0d fetched slot %0d cause %0d data %h", cycles, u_cmd.fetch_cmd.slot,
               u_cmd.fetch_cmd.cause, u_cmd.fetch_cmd.data[63:0]);
    end
    if (trace && u_cmd.dec_valid && u_cmd.dec_ready) begin
      $display("%0d dispatch slot %0d kind %0d cause %0d tag %h", cycles, u_cmd.dec.slot,
               u_cmd.dec.kind, u_cmd.dec.cause, u_cmd.dec.tag);
    end
    if (trace && u_cmd.u_fetch.beat_fire) begin
      $display("%0d fetch beat %h resp %0d", cycles, u_cmd.axi_cmd_r.data[63:0],
               u_cmd.axi_cmd_r.resp);
    end
  end

  `include "jm_ctrl_tb_order.svh"
  `include "jm_ctrl_tb_tasks.svh"
  `include "jm_ctrl_tb_abort.svh"
  `include "jm_ctrl_tb_tests.svh"

endmodule
