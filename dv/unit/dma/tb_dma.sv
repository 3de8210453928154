module tb_dma
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  logic engine_abort,
    output logic idle,

    input  logic                   cmd_valid,
    output logic                   cmd_ready,
    input  logic [     SLOT_W-1:0] cmd_slot,
    input  logic                   cmd_store,
    input  logic [ AXI_ADDR_W-1:0] cmd_mem_addr,
    input  logic [SPAD_ADDR_W-1:0] cmd_spad_addr,
    input  logic [  SPAD_ADDR_W:0] cmd_row_bytes,
    input  logic [           15:0] cmd_count1,
    input  logic [           15:0] cmd_count2,
    input  logic [           31:0] cmd_mem_stride1,
    input  logic [           31:0] cmd_mem_stride2,
    input  logic [SPAD_ADDR_W-1:0] cmd_spad_stride1,
    input  logic [SPAD_ADDR_W-1:0] cmd_spad_stride2,
    output logic                   cmd_done_valid,
    output logic [     SLOT_W-1:0] cmd_done_slot,
    output logic                   cmd_done_error,
    output logic [            7:0] cmd_done_cause,
    output logic [ AXI_ADDR_W-1:0] cmd_done_addr,

    input  logic                   seq_valid,
    output logic                   seq_ready,
    input  logic [     SLOT_W-1:0] seq_slot,
    input  logic                   seq_store,
    input  logic [ AXI_ADDR_W-1:0] seq_mem_addr,
    input  logic [SPAD_ADDR_W-1:0] seq_spad_addr,
    input  logic [  SPAD_ADDR_W:0] seq_row_bytes,
    input  logic [           15:0] seq_count1,
    input  logic [           15:0] seq_count2,
    input  logic [           31:0] seq_mem_stride1,
    input  logic [           31:0] seq_mem_stride2,
    input  logic [SPAD_ADDR_W-1:0] seq_spad_stride1,
    input  logic [SPAD_ADDR_W-1:0] seq_spad_stride2,
    output logic                   seq_done_valid,
    output logic [     SLOT_W-1:0] seq_done_slot,
    output logic                   seq_done_error,
    output logic [            7:0] seq_done_cause,
    output logic [ AXI_ADDR_W-1:0] seq_done_addr,

    output logic                  ar_valid,
    input  logic                  ar_ready,
    output logic [AXI_ADDR_W-1:0] ar_addr,
    output logic [ AXI_LEN_W-1:0] ar_len,
    output logic [           2:0] ar_size,

    input  logic                                  r_valid,
    output logic                                  r_ready,
    input  logic [jm_cfg#(BUILD)::AXI_DATA_W-1:0] r_data,
    input  logic [                           1:0] r_resp,
    input  logic                                  r_last,

    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [ AXI_LEN_W-1:0] aw_len,
    output logic [           2:0] aw_size,

    output logic                                  w_valid,
    input  logic                                  w_ready,
    output logic [jm_cfg#(BUILD)::AXI_DATA_W-1:0] w_data,
    output logic [jm_cfg#(BUILD)::AXI_STRB_W-1:0] w_strb,
    output logic                                  w_last,

    input  logic       b_valid,
    output logic       b_ready,
    input  logic [1:0] b_resp,

    output logic                                   spad_wr_valid,
    input  logic                                   spad_wr_ready,
    output logic                                   spad_wr_write,
    output logic [jm_cfg#(BUILD)::LINE_ADDR_W-1:0] spad_wr_line,
    output logic [ jm_cfg#(BUILD)::LINE_BYTES-1:0] spad_wr_mask,
    output logic [  jm_cfg#(BUILD)::LINE_BITS-1:0] spad_wr_data,

    output logic                                   spad_rd_valid,
    input  logic                                   spad_rd_ready,
    output logic                                   spad_rd_write,
    output logic [jm_cfg#(BUILD)::LINE_ADDR_W-1:0] spad_rd_line,
    input  logic                                   spad_data_valid,
    input  logic [  jm_cfg#(BUILD)::LINE_BITS-1:0] spad_data
);

  typedef jm_cfg#(BUILD) cfg;

  jm_dma_desc_t cmd_desc;
  jm_dma_desc_t seq_desc;
  jm_done_t cmd_done;
  jm_done_t seq_done;
  jm_axi_addr_t ar;
  jm_axi_addr_t aw;
  cfg::axi_r_t r;
  cfg::axi_w_t w;
  jm_axi_b_t b;
  cfg::spad_req_t spad_wr;
  cfg::spad_req_t spad_rd;
  cfg::spad_rsp_t spad_rsp;
  jm_release_t [DMA_RELEASES-1:0] dma_sb_release;

  always_comb begin
    cmd_desc = '0;
    cmd_desc.job.slot = cmd_slot;
    cmd_desc.job.id = CMD_ID_W'(cmd_slot);
    cmd_desc.store = cmd_store;
    cmd_desc.mem_addr = cmd_mem_addr;
    cmd_desc.spad_addr = cmd_spad_addr;
    cmd_desc.row_bytes = cmd_row_bytes;
    cmd_desc.count1 = cmd_count1;
    cmd_desc.count2 = cmd_count2;
    cmd_desc.mem_stride1 = cmd_mem_stride1;
    cmd_desc.mem_stride2 = cmd_mem_stride2;
    cmd_desc.spad_stride1 = cmd_spad_stride1;
    cmd_desc.spad_stride2 = cmd_spad_stride2;
    seq_desc = '0;
    seq_desc.job.slot = seq_slot;
    seq_desc.store = seq_store;
    seq_desc.mem_addr = seq_mem_addr;
    seq_desc.spad_addr = seq_spad_addr;
    seq_desc.row_bytes = seq_row_bytes;
    seq_desc.count1 = seq_count1;
    seq_desc.count2 = seq_count2;
    seq_desc.mem_stride1 = seq_mem_stride1;
    seq_desc.mem_stride2 = seq_mem_stride2;
    seq_desc.spad_stride1 = seq_spad_stride1;
    seq_desc.spad_stride2 = seq_spad_stride2;
  end

  assign cmd_done_slot = cmd_done.job.slot;
  assign cmd_done_error = cmd_done.error;
  assign cmd_done_cause = cmd_done.cause;
  assign cmd_done_addr = cmd_done.addr;
  assign seq_done_slot = seq_done.job.slot;
  assign seq_done_error = seq_done.error;
  assign seq_done_cause = seq_done.cause;
  assign seq_done_addr = seq_done.addr;

  assign ar_addr = ar.addr;
  assign ar_len = ar.len;
  assign ar_size = ar.size;
  assign aw_addr = aw.addr;
  assign aw_len = aw.len;
  assign aw_size = aw.size;
  assign r.data = r_data;
  assign r.resp = r_resp;
  assign r.last = r_last;
  assign w_data = w.data;
  assign w_strb = w.strb;
  assign w_last = w.last;
  assign b.resp = b_resp;
  assign spad_wr_write = spad_wr.write;
  assign spad_wr_line = spad_wr.line;
  assign spad_wr_mask = spad_wr.mask;
  assign spad_wr_data = spad_wr.data;
  assign spad_rd_write = spad_rd.write;
  assign spad_rd_line = spad_rd.line;
  assign spad_rsp.data = spad_data;

  jm_dma #(
      .BUILD(BUILD)
  ) u_dma (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_dma_desc_valid (cmd_valid),
      .cmd_dma_desc_ready (cmd_ready),
      .cmd_dma_desc       (cmd_desc),
      .dma_cmd_done_valid (cmd_done_valid),
      .dma_cmd_done       (cmd_done),
      .seq_dma_desc_valid (seq_valid),
      .seq_dma_desc_ready (seq_ready),
      .seq_dma_desc       (seq_desc),
      .dma_seq_done_valid (seq_done_valid),
      .dma_seq_done       (seq_done),
      .cmd_eng_abort      (engine_abort),
      .regs_dma_hold      (engine_abort),
      .dma_cmd_idle       (idle),
      .dma_sb_release     (dma_sb_release),
      .dma_axi_ar_valid   (ar_valid),
      .dma_axi_ar_ready   (ar_ready),
      .dma_axi_ar         (ar),
      .axi_dma_r_valid    (r_valid),
      .axi_dma_r_ready    (r_ready),
      .axi_dma_r          (r),
      .dma_axi_aw_valid   (aw_valid),
      .dma_axi_aw_ready   (aw_ready),
      .dma_axi_aw         (aw),
      .dma_axi_w_valid    (w_valid),
      .dma_axi_w_ready    (w_ready),
      .dma_axi_w          (w),
      .axi_dma_b_valid    (b_valid),
      .axi_dma_b_ready    (b_ready),
      .axi_dma_b          (b),
      .dma_spad_wr_valid  (spad_wr_valid),
      .spad_dma_wr_ready  (spad_wr_ready),
      .dma_spad_wr        (spad_wr),
      .dma_spad_rd_valid  (spad_rd_valid),
      .spad_dma_rd_ready  (spad_rd_ready),
      .dma_spad_rd        (spad_rd),
      .spad_dma_data_valid(spad_data_valid),
      .spad_dma_data      (spad_rsp)
  );

  // Every load and store of the command queue releases its scratchpad range exactly once, no
  // later than its done. Ids repeat every eight slots, so the counts are kept per id.
  localparam int unsigned IDS = 1 << CMD_ID_W;
  int accepted[DMA_RELEASES][IDS];
  int released[DMA_RELEASES][IDS];
  int completed[DMA_RELEASES][IDS];
  int done_order[$];

  always @(posedge clk) begin
    if (!rst_n || engine_abort) begin
      accepted = '{default: 0};
      released = '{default: 0};
      completed = '{default: 0};
      done_order.delete();
    end else begin
      for (int i = 0; i < DMA_RELEASES; i++) begin
        if (dma_sb_release[i].valid) begin
          int id;
          id = int'(dma_sb_release[i].id);
          if (dma_sb_release[i].region != REGION_DMA_SPAD)
            $error("DMA release of id %0d names region %0d", id, dma_sb_release[i].region);
          if (released[i][id] >= accepted[i][id])
            $error("%s release of id %0d with none outstanding", (i == 0) ? "load" : "store", id);
          released[i][id]++;
        end
      end
      if (cmd_done_valid && done_order.size() != 0) begin
        int kind;
        int id;
        kind = done_order[0] / IDS;
        id = done_order[0] % IDS;
        void'(done_order.pop_front());
        if (completed[kind][id] >= released[kind][id])
          $error("done of slot %0d before the release of its range", cmd_done_slot);
        completed[kind][id]++;
      end
      if (cmd_valid && cmd_ready) begin
        accepted[int'(cmd_store)][int'(CMD_ID_W'(cmd_slot))]++;
        done_order.push_back(int'(cmd_store) * IDS + int'(CMD_ID_W'(cmd_slot)));
      end
    end
  end

endmodule
