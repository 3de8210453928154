module jm_dma
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e   BUILD       = JM_BUILD_LARGE,
    parameter int unsigned ORDER_DEPTH = DMA_ORDER_DEPTH,
    parameter int unsigned HELD_DEPTH  = DMA_HELD_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input  logic         cmd_dma_desc_valid,
    output logic         cmd_dma_desc_ready,
    input  jm_dma_desc_t cmd_dma_desc,
    output logic         dma_cmd_done_valid,
    output jm_done_t     dma_cmd_done,

    input  logic         seq_dma_desc_valid,
    output logic         seq_dma_desc_ready,
    input  jm_dma_desc_t seq_dma_desc,
    output logic         dma_seq_done_valid,
    output jm_done_t     dma_seq_done,

    input  logic cmd_eng_abort,
    input  logic regs_dma_hold,
    output logic dma_cmd_idle,

    output jm_release_t [DMA_RELEASES-1:0] dma_sb_release,

    output logic         dma_axi_ar_valid,
    input  logic         dma_axi_ar_ready,
    output jm_axi_addr_t dma_axi_ar,

    input  logic                   axi_dma_r_valid,
    output logic                   axi_dma_r_ready,
    input  jm_cfg#(BUILD)::axi_r_t axi_dma_r,

    output logic         dma_axi_aw_valid,
    input  logic         dma_axi_aw_ready,
    output jm_axi_addr_t dma_axi_aw,

    output logic                   dma_axi_w_valid,
    input  logic                   dma_axi_w_ready,
    output jm_cfg#(BUILD)::axi_w_t dma_axi_w,

    input  logic      axi_dma_b_valid,
    output logic      axi_dma_b_ready,
    input  jm_axi_b_t axi_dma_b,

    output logic                      dma_spad_wr_valid,
    input  logic                      spad_dma_wr_ready,
    output jm_cfg#(BUILD)::spad_req_t dma_spad_wr,

    output logic                      dma_spad_rd_valid,
    input  logic                      spad_dma_rd_ready,
    output jm_cfg#(BUILD)::spad_req_t dma_spad_rd,
    input  logic                      spad_dma_data_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_dma_data
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned ENGINES = 2;
  localparam int unsigned ENGINE_RD = 0;
  localparam int unsigned ENGINE_WR = 1;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned HELD_CNT_W = $clog2(HELD_DEPTH + 1);
  localparam int unsigned RUN_W = $clog2(DMA_SEQ_RUN + 1);
  localparam int unsigned RELEASE_LOAD = 0;
  localparam int unsigned RELEASE_STORE = 1;

  logic abort;

  logic [DMA_QUEUES-1:0] queue_valid;
  logic [DMA_QUEUES-1:0] queue_pop;
  jm_dma_desc_t [DMA_QUEUES-1:0] queue_head;
  logic [DMA_QUEUES-1:0][$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic cmd_push_ready;
  logic seq_push_ready;

  logic [DMA_QUEUES-1:0] queue_engine;
  logic [DMA_QUEUES-1:0] queue_want;
  logic [DMA_QUEUES-1:0] queue_grant;
  logic [DMA_QUEUES-1:0] queue_go;
  logic queue_conflict;
  logic cmd_turn;
  logic [ENGINES-1:0][RUN_W-1:0] seq_run_q;
  logic [ENGINES-1:0] engine_valid;
  logic [ENGINES-1:0] engine_ready;
  jm_dma_job_t [ENGINES-1:0] engine_job;
  logic [ENGINES-1:0] engine_done_valid;
  logic [ENGINES-1:0] engine_done_ready;
  jm_dma_done_t [ENGINES-1:0] engine_done;
  logic [ENGINES-1:0] engine_idle;

  logic [DMA_QUEUES-1:0] order_in_ready;
  logic [DMA_QUEUES-1:0] order_valid;
  logic [DMA_QUEUES-1:0] order_pop;
  logic [DMA_QUEUES-1:0] order_head;
  logic [DMA_QUEUES-1:0][ORDER_CNT_W-1:0] order_count;

  logic [ENGINES-1:0] held_valid;
  logic [ENGINES-1:0] held_pop;
  jm_dma_done_t [ENGINES-1:0] held_head;
  logic [ENGINES-1:0][HELD_CNT_W-1:0] held_count;

  logic [DMA_QUEUES-1:0] queue_done_valid;
  jm_done_t [DMA_QUEUES-1:0] queue_done;
  logic store_release_valid;
  logic [CMD_ID_W-1:0] store_release_id;

  assign abort = cmd_eng_abort;

  // A sequencer job whose descriptor has failed sends no more bursts. Its later descriptors are
  // walked as empty ones until the abort of the error drain.
  logic drop_valid_q;
  jm_job_t drop_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
      drop_job_q   <= '0;
    end else if (abort) begin
      drop_valid_q <= 1'b0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (engine_done_valid[engine] && engine_done_ready[engine] &&
            (engine_done[engine].source == DMA_QUEUE_SEQ) && engine_done[engine].done.error) begin
          drop_valid_q <= 1'b1;
          drop_job_q   <= engine_done[engine].done.job;
        end
      end
    end
  end

  // request queues, dropped while aborting
  assign cmd_dma_desc_ready = abort || cmd_push_ready;
  assign seq_dma_desc_ready = abort || seq_push_ready;

  jm_fifo #(
      .T(jm_dma_desc_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_cmd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (cmd_dma_desc_valid && !abort),
      .in_ready (cmd_push_ready),
      .in_data  (cmd_dma_desc),
      .out_valid(queue_valid[DMA_QUEUE_CMD]),
      .out_ready(queue_pop[DMA_QUEUE_CMD]),
      .out_data (queue_head[DMA_QUEUE_CMD]),
      .count    (queue_count[DMA_QUEUE_CMD])
  );

  jm_fifo #(
      .T(jm_dma_desc_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_seq_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (seq_dma_desc_valid && !abort),
      .in_ready (seq_push_ready),
      .in_data  (seq_dma_desc),
      .out_valid(queue_valid[DMA_QUEUE_SEQ]),
      .out_ready(queue_pop[DMA_QUEUE_SEQ]),
      .out_data (queue_head[DMA_QUEUE_SEQ]),
      .count    (queue_count[DMA_QUEUE_SEQ])
  );

  // dispatch from the queue heads, the sequencer queue first unless the command head's turn has come
  always_comb begin
    for (int unsigned queue = 0; queue < DMA_QUEUES; queue++) begin
      queue_engine[queue] = queue_head[queue].store;
      queue_want[queue]   = queue_valid[queue] && !abort && order_in_ready[queue];
    end
    queue_conflict = queue_want[DMA_QUEUE_SEQ] && queue_want[DMA_QUEUE_CMD] &&
        (queue_engine[DMA_QUEUE_SEQ] == queue_engine[DMA_QUEUE_CMD]);
    cmd_turn = (seq_run_q[queue_engine[DMA_QUEUE_CMD]] == RUN_W'(DMA_SEQ_RUN));
    queue_grant[DMA_QUEUE_SEQ] = queue_want[DMA_QUEUE_SEQ] && !(queue_conflict && cmd_turn);
    queue_grant[DMA_QUEUE_CMD] = queue_want[DMA_QUEUE_CMD] && !(queue_conflict && !cmd_turn);

    engine_valid = '0;
    engine_job = '0;
    queue_go = '0;
    for (int unsigned queue = 0; queue < DMA_QUEUES; queue++) begin
      if (queue_grant[queue]) begin
        engine_valid[queue_engine[queue]] = 1'b1;
        engine_job[queue_engine[queue]] = '{
            source: jm_dma_queue_e'(queue),
            desc: queue_head[queue]
        };
        queue_go[queue] = engine_ready[queue_engine[queue]];
      end
    end
  end

  assign queue_pop = queue_go;

  // sequencer grants that passed a waiting command head, per engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run_q <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (abort || (queue_go[DMA_QUEUE_CMD] && (queue_engine[DMA_QUEUE_CMD] == engine[0]))) begin
          seq_run_q[engine] <= '0;
        end else if (queue_go[DMA_QUEUE_SEQ] && queue_conflict &&
                     (queue_engine[DMA_QUEUE_SEQ] == engine[0])) begin
          seq_run_q[engine] <= seq_run_q[engine] + 1'b1;
        end
      end
    end
  end

  jm_dma_rd #(
      .BUILD(BUILD)
  ) u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .hold             (regs_dma_hold),
      .drop_valid       (drop_valid_q),
      .drop_job         (drop_job_q),
      .job_valid        (engine_valid[ENGINE_RD]),
      .job_ready        (engine_ready[ENGINE_RD]),
      .job              (engine_job[ENGINE_RD]),
      .done_valid       (engine_done_valid[ENGINE_RD]),
      .done_ready       (engine_done_ready[ENGINE_RD]),
      .done             (engine_done[ENGINE_RD]),
      .idle             (engine_idle[ENGINE_RD]),
      .dma_axi_ar_valid (dma_axi_ar_valid),
      .dma_axi_ar_ready (dma_axi_ar_ready),
      .dma_axi_ar       (dma_axi_ar),
      .axi_dma_r_valid  (axi_dma_r_valid),
      .axi_dma_r_ready  (axi_dma_r_ready),
      .axi_dma_r        (axi_dma_r),
      .dma_spad_wr_valid(dma_spad_wr_valid),
      .spad_dma_wr_ready(spad_dma_wr_ready),
      .dma_spad_wr      (dma_spad_wr)
  );

  jm_dma_wr #(
      .BUILD(BUILD)
  ) u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .hold               (regs_dma_hold),
      .drop_valid         (drop_valid_q),
      .drop_job           (drop_job_q),
      .job_valid          (engine_valid[ENGINE_WR]),
      .job_ready          (engine_ready[ENGINE_WR]),
      .job                (engine_job[ENGINE_WR]),
      .done_valid         (engine_done_valid[ENGINE_WR]),
      .done_ready         (engine_done_ready[ENGINE_WR]),
      .done               (engine_done[ENGINE_WR]),
      .idle               (engine_idle[ENGINE_WR]),
      .release_valid      (store_release_valid),
      .release_id         (store_release_id),
      .dma_axi_aw_valid   (dma_axi_aw_valid),
      .dma_axi_aw_ready   (dma_axi_aw_ready),
      .dma_axi_aw         (dma_axi_aw),
      .dma_axi_w_valid    (dma_axi_w_valid),
      .dma_axi_w_ready    (dma_axi_w_ready),
      .dma_axi_w          (dma_axi_w),
      .axi_dma_b_valid    (axi_dma_b_valid),
      .axi_dma_b_ready    (axi_dma_b_ready),
      .axi_dma_b          (axi_dma_b),
      .dma_spad_rd_valid  (dma_spad_rd_valid),
      .spad_dma_rd_ready  (spad_dma_rd_ready),
      .dma_spad_rd        (dma_spad_rd),
      .spad_dma_data_valid(spad_dma_data_valid),
      .spad_dma_data      (spad_dma_data)
  );

  // engine of every dispatched descriptor, per queue in dispatch order
  for (genvar queue = 0; queue < DMA_QUEUES; queue++) begin : g_queue
    jm_fifo #(
        .T(logic),
        .DEPTH(ORDER_DEPTH)
    ) u_order_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (queue_go[queue]),
        .in_ready (order_in_ready[queue]),
        .in_data  (queue_engine[queue]),
        .out_valid(order_valid[queue]),
        .out_ready(order_pop[queue]),
        .out_data (order_head[queue]),
        .count    (order_count[queue])
    );

    assign order_pop[queue] = order_valid[queue] && held_valid[order_head[queue]] &&
        (held_head[order_head[queue]].source == jm_dma_queue_e'(queue));
    assign queue_done_valid[queue] = order_pop[queue] && !abort;
    assign queue_done[queue] = held_head[order_head[queue]].done;
  end

  // completions of each engine, in its own order, until their queue reaches them
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    jm_fifo #(
        .T(jm_dma_done_t),
        .DEPTH(HELD_DEPTH)
    ) u_held_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (engine_done_valid[engine]),
        .in_ready (engine_done_ready[engine]),
        .in_data  (engine_done[engine]),
        .out_valid(held_valid[engine]),
        .out_ready(held_pop[engine]),
        .out_data (held_head[engine]),
        .count    (held_count[engine])
    );

    assign held_pop[engine] = held_valid[engine] &&
        order_pop[held_head[engine].source] && (order_head[held_head[engine].source] == engine[0]);
  end

  // A load's destination is released when the read engine completes it, which is when its last
  // line write has been accepted. Its done may still wait behind an older store of its queue.
  logic [DMA_RELEASES-1:0] release_valid_q;
  logic [DMA_RELEASES-1:0][CMD_ID_W-1:0] release_id_q;
  logic load_release;

  assign load_release = engine_done_valid[ENGINE_RD] && engine_done_ready[ENGINE_RD]
      && (engine_done[ENGINE_RD].source == DMA_QUEUE_CMD) && !abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= '0;
      release_id_q <= '0;
    end else begin
      release_valid_q[RELEASE_LOAD]  <= load_release;
      release_valid_q[RELEASE_STORE] <= store_release_valid;
      if (load_release) begin
        release_id_q[RELEASE_LOAD] <= engine_done[ENGINE_RD].done.job.id;
      end
      if (store_release_valid) begin
        release_id_q[RELEASE_STORE] <= store_release_id;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DMA_RELEASES; i++) begin
      dma_sb_release[i] = '{
          valid: release_valid_q[i],
          id: release_id_q[i],
          region: REGION_DMA_SPAD
      };
    end
  end

  assign dma_cmd_done_valid = queue_done_valid[DMA_QUEUE_CMD];
  assign dma_cmd_done = queue_done[DMA_QUEUE_CMD];
  assign dma_seq_done_valid = queue_done_valid[DMA_QUEUE_SEQ];
  assign dma_seq_done = queue_done[DMA_QUEUE_SEQ];

  assign dma_cmd_idle = (queue_valid == '0) && (order_valid == '0) && (engine_idle == '1);

  /* verilator lint_off UNUSED */
  // occupancy is checked by the bound fifo checkers
  logic unused_status;
  assign unused_status = ^{queue_count, order_count, held_count};
  /* verilator lint_on UNUSED */

endmodule
