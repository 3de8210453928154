module jm_dma_formal (
    input logic clk,

    input logic cmd_valid,
    input logic cmd_store,
    input logic seq_valid,
    input logic seq_store,
    input logic abort_request
);

  import jm_pkg::*;
  import jm_dma_pkg::*;

  localparam jm_build_e BUILD = JM_BUILD_SMALL;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned HELD_DEPTH = 2;

  typedef jm_cfg#(BUILD) cfg;

  logic rst_n;
  logic initial_q = 1'b1;

  logic abort_q;
  logic cmd_ready;
  logic seq_ready;
  jm_dma_desc_t cmd_desc;
  jm_dma_desc_t seq_desc;
  logic cmd_done_valid;
  logic seq_done_valid;
  jm_done_t cmd_done;
  jm_done_t seq_done;
  logic idle;

  logic cmd_take;
  logic seq_take;
  logic [TAG_W-1:0] cmd_tag_q;
  logic [TAG_W-1:0] seq_tag_q;
  logic [TAG_W-1:0] cmd_next_q;
  logic [TAG_W-1:0] seq_next_q;
  logic [TAG_W-1:0] cmd_tag;
  logic [TAG_W-1:0] seq_tag;
  logic [2:0] passed_q;
  logic cmd_waits;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assign rst_n = !initial_q;

  // descriptors tagged with their acceptance count per queue
  always_comb begin
    cmd_desc = '0;
    cmd_desc.store = cmd_store;
    cmd_desc.job.slot = SLOT_W'(cmd_tag_q);
    seq_desc = '0;
    seq_desc.store = seq_store;
    seq_desc.job.slot = SLOT_W'(seq_tag_q);
  end

  assign cmd_take = cmd_valid && cmd_ready;
  assign seq_take = seq_valid && seq_ready;
  assign cmd_tag  = cmd_tag_q + TAG_W'(cmd_take);
  assign seq_tag  = seq_tag_q + TAG_W'(seq_take);

  // the abort is held until the DMA reports idle, as the command processor does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (!abort_q) begin
      abort_q <= abort_request;
    end else if (idle) begin
      abort_q <= 1'b0;
    end
  end

  jm_dma #(
      .BUILD(BUILD),
      .ORDER_DEPTH(ORDER_DEPTH),
      .HELD_DEPTH(HELD_DEPTH)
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
      .cmd_eng_abort      (abort_q),
      .regs_dma_hold      (1'b0),
      .dma_cmd_idle       (idle),
      .dma_axi_ar_valid   (),
      .dma_axi_ar_ready   (1'b0),
      .dma_axi_ar         (),
      .axi_dma_r_valid    (1'b0),
      .axi_dma_r_ready    (),
      .axi_dma_r          ('0),
      .dma_axi_aw_valid   (),
      .dma_axi_aw_ready   (1'b0),
      .dma_axi_aw         (),
      .dma_axi_w_valid    (),
      .dma_axi_w_ready    (1'b0),
      .dma_axi_w          (),
      .axi_dma_b_valid    (1'b0),
      .axi_dma_b_ready    (),
      .axi_dma_b          ('0),
      .dma_spad_wr_valid  (),
      .spad_dma_wr_ready  (1'b0),
      .dma_spad_wr        (),
      .dma_spad_rd_valid  (),
      .spad_dma_rd_ready  (1'b0),
      .dma_spad_rd        (),
      .spad_dma_data_valid(1'b0),
      .spad_dma_data      ('0)
  );

  // next done expected per queue, everything accepted so far is dropped by an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_tag_q  <= '0;
      seq_tag_q  <= '0;
      cmd_next_q <= '0;
      seq_next_q <= '0;
    end else begin
      cmd_tag_q <= cmd_tag;
      seq_tag_q <= seq_tag;
      if (abort_q) begin
        cmd_next_q <= cmd_tag;
        seq_next_q <= seq_tag;
      end else begin
        cmd_next_q <= cmd_next_q + TAG_W'(cmd_done_valid);
        seq_next_q <= seq_next_q + TAG_W'(seq_done_valid);
      end
    end
  end

  // sequencer dispatches that passed a waiting command head of the same engine
  assign cmd_waits = u_dma.queue_valid[DMA_QUEUE_CMD] && u_dma.order_in_ready[DMA_QUEUE_CMD] &&
      !abort_q && !u_dma.queue_go[DMA_QUEUE_CMD];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (!cmd_waits) begin
      passed_q <= '0;
    end else if (u_dma.queue_go[DMA_QUEUE_SEQ] &&
                 (u_dma.queue_engine[DMA_QUEUE_SEQ] == u_dma.queue_engine[DMA_QUEUE_CMD])) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // each done is the oldest descriptor of its queue that has none yet
      if (cmd_done_valid) begin
        assert (cmd_done.job.slot == SLOT_W'(cmd_next_q));
        assert (cmd_next_q != cmd_tag_q);
      end
      if (seq_done_valid) begin
        assert (seq_done.job.slot == SLOT_W'(seq_next_q));
        assert (seq_next_q != seq_tag_q);
      end

      // nothing reported during an abort, nothing left once idle
      if (abort_q) begin
        assert (!cmd_done_valid && !seq_done_valid);
      end
      if (idle && !abort_q) begin
        assert (cmd_next_q == cmd_tag_q && seq_next_q == seq_tag_q);
      end

      // a waiting command head is passed by at most DMA_SEQ_RUN sequencer descriptors
      assert (32'(passed_q) <= DMA_SEQ_RUN);
    end
  end

  // at most 2^TAG_W - 1 descriptors of a queue without a done, so the tags stay unique
  always_comb begin
    if (rst_n) begin
      assume (TAG_W'(cmd_tag_q - cmd_next_q) != '1 || !cmd_valid);
      assume (TAG_W'(seq_tag_q - seq_next_q) != '1 || !seq_valid);
    end
  end

  // an abort that found work in flight
  logic abort_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_busy_q <= 1'b0;
    end else if (!abort_q) begin
      abort_busy_q <= 1'b0;
    end else if (!idle) begin
      abort_busy_q <= 1'b1;
    end
  end

  // both queues deliver in one cycle, a full holding fifo, a busy abort that drains
  always_comb begin
    if (rst_n) begin
      cover (cmd_done_valid && seq_done_valid);
      cover (!u_dma.engine_done_ready[0]);
      cover (abort_q && idle && abort_busy_q);
      cover (passed_q == 3'(DMA_SEQ_RUN));
    end
  end

endmodule
