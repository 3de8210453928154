module jm_cmd_chk
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jm_regs_cmd_t regs_cmd_ctrl,
    input jm_cmd_regs_t cmd_regs_status,

    input logic         cmd_dma_desc_valid,
    input logic         cmd_dma_desc_ready,
    input jm_dma_desc_t cmd_dma_desc,
    input logic         dma_cmd_done_valid,
    input jm_done_t     dma_cmd_done,
    input logic         cmd_seq_mm_valid,
    input logic         cmd_seq_mm_ready,
    input jm_mm_desc_t  cmd_seq_mm,
    input logic         seq_cmd_done_valid,
    input jm_done_t     seq_cmd_done,
    input logic         cmd_eng_abort,

    input logic                      cmd_axi_ar_valid,
    input logic                      cmd_axi_ar_ready,
    input jm_axi_addr_t              cmd_axi_ar,
    input logic                      cmd_axi_aw_valid,
    input logic                      cmd_axi_aw_ready,
    input jm_axi_addr_t              cmd_axi_aw,
    input logic                      record_issue,
    input logic         [SLOT_W-1:0] record_slot,
    input logic         [$clog2(jm_cmd_pkg::RECORD_DEPTH+1)-1:0] record_count,
    input logic                      cmd_vpu_pp_valid,
    input logic                      cmd_vpu_pp_ready,
    input jm_pp_desc_t               cmd_vpu_pp,
    input logic         [jm_cmd_pkg::RETIRE_DEPTH-1:0] sb_cmd_granted
);

  // descriptors held until taken, unless the engines are told to abort
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_dma_desc_valid && !cmd_dma_desc_ready |=> cmd_dma_desc_valid && $stable(
      cmd_dma_desc
  ))
  else $error("DMA descriptor dropped before ready");
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_seq_mm_valid && !cmd_seq_mm_ready |=> cmd_seq_mm_valid && $stable(
      cmd_seq_mm
  ))
  else $error("matmul descriptor dropped before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_axi_ar_valid && !cmd_axi_ar_ready |=> cmd_axi_ar_valid && $stable(
      cmd_axi_ar
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_axi_aw_valid && !cmd_axi_aw_ready |=> cmd_axi_aw_valid && $stable(
      cmd_axi_aw
  ));

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_vpu_pp_valid && !cmd_vpu_pp_ready |=> cmd_vpu_pp_valid && $stable(
      cmd_vpu_pp
  ))
  else $error("post-process descriptor dropped before ready");

  // a descriptor reaches its engine only while its command is granted
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_dma_desc_valid |-> sb_cmd_granted[cmd_dma_desc.job.id])
  else $error("DMA descriptor of id %0d without a grant", cmd_dma_desc.job.id);
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_seq_mm_valid |-> sb_cmd_granted[cmd_seq_mm.job.id])
  else $error("matmul descriptor of id %0d without a grant", cmd_seq_mm.job.id);
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_vpu_pp_valid |-> sb_cmd_granted[cmd_vpu_pp.job.id])
  else $error("post-process descriptor of id %0d without a grant", cmd_vpu_pp.job.id);

  // the head moves by one slot per retired command, or by a register write
  logic [SLOT_W-1:0] mask;

  assign mask = SLOT_W'((32'd1 << regs_cmd_ctrl.ring_log2) - 32'd1);

  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      regs_cmd_ctrl.head_we
  ) && $changed(
      cmd_regs_status.head
  ) |-> cmd_regs_status.head == (($past(
      cmd_regs_status.head
  ) + 1'b1) & mask) && cmd_regs_status.retired == $past(
      cmd_regs_status.retired
  ) + 1)
  else $error("head jumped from %0d to %0d", $past(cmd_regs_status.head), cmd_regs_status.head);

  // records are issued in ring order from the oldest command not yet retired
  assert property (@(posedge clk) disable iff (!rst_n)
      record_issue |-> record_slot == ((cmd_regs_status.head + SLOT_W'(record_count)) & mask))
  else $error("record for slot %0d with head at %0d and %0d in flight", record_slot,
              cmd_regs_status.head, record_count);

  // head write only while disabled and idle
  assert property (@(posedge clk) disable iff (!rst_n) regs_cmd_ctrl.head_we |-> !$past(
      cmd_regs_status.busy
  ) && !regs_cmd_ctrl.enable);

endmodule
