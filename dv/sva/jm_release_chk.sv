module jm_release_chk
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE,
    parameter int unsigned RELEASES = 7,
    parameter int unsigned PASS_SLOT_W = 2,
    parameter int unsigned STAGE_COUNT_W = 24,
    localparam int unsigned IDS = 1 << CMD_ID_W,
    localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD) / jm_spad_line_bytes(BUILD)),
    localparam int unsigned FEED_PORTS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_eng_abort,

    // scoreboard ports
    input logic                                    cmd_sb_reg_valid,
    input logic                                    sb_cmd_reg_ready,
    input logic [   CMD_ID_W-1:0]                  cmd_sb_reg_id,
    input logic [SB_REGION_W-1:0]                  cmd_sb_reg_region,
    input logic                                    cmd_sb_reg_used,
    input logic [SPAD_ADDR_W-1:0]                  cmd_sb_reg_base,
    input logic [  SPAD_ADDR_W:0]                  cmd_sb_reg_end,
    input logic [   RELEASES-1:0]                  release_valid,
    input logic [   RELEASES-1:0][   CMD_ID_W-1:0] release_id,
    input logic [   RELEASES-1:0]                  release_all,
    input logic [   RELEASES-1:0][SB_REGION_W-1:0] release_region,
    input logic                                    cmd_sb_flush_valid,
    input logic [        IDS-1:0]                  cmd_sb_flush_ids,

    // engine entry and completion
    input logic     cmd_seq_mm_take,
    input jm_job_t  cmd_seq_mm_job,
    input logic     seq_cmd_done_valid,
    input jm_done_t seq_cmd_done,
    input logic     cmd_vpu_pp_take,
    input jm_job_t  cmd_vpu_pp_job,
    input logic     vpu_cmd_done_valid,
    input jm_done_t vpu_cmd_done,
    input logic     dma_cmd_done_valid,
    input jm_done_t dma_cmd_done,

    // feeder passes and the requests of its three ports (activations, weights, A scales)
    input logic                                    feed_pass_push,
    input logic [   CMD_ID_W-1:0]                  seq_cmd_id,
    input logic [PASS_SLOT_W-1:0]                  feed_push_slot,
    input logic [ FEED_PORTS-1:0][PASS_SLOT_W-1:0] feed_walk_slot,
    input logic [ FEED_PORTS-1:0]                  feed_advance,
    input logic [ FEED_PORTS-1:0][            1:0] feed_queue_count,
    input logic [ FEED_PORTS-1:0]                  feed_queue_wr,
    input logic [ FEED_PORTS-1:0]                  feed_queue_rd,
    input logic [ FEED_PORTS-1:0][LINE_ADDR_W-1:0] feed_queue_line0,
    input logic [ FEED_PORTS-1:0][LINE_ADDR_W-1:0] feed_queue_line1,
    input logic [ FEED_PORTS-1:0]                  feed_reader_take,

    // staging buffers of the sequencer, returned at marks of rows handed to the feeder
    input logic [STAGE_COUNT_W-1:0] seq_rows_end,
    input logic                     seq_a_staged,
    input logic                     seq_b_staged,
    input logic                     seq_a_buffer_free,
    input logic [STAGE_COUNT_W-1:0] seq_a_buffer_mark,
    input logic                     seq_b_buffer_free,
    input logic [STAGE_COUNT_W-1:0] seq_b_buffer_mark,

    // scratchpad requests of every unit
    input logic                      [SPAD_REQUESTERS-1:0] unit_spad_req_valid,
    input jm_cfg#(BUILD)::spad_req_t [SPAD_REQUESTERS-1:0] unit_spad_req,

    // DMA read engine owner, and the write engine's descriptors, spans and line reads
    input logic                          dma_rd_owner_valid,
    input jm_dma_queue_e                 dma_rd_owner_source,
    input jm_job_t                       dma_rd_owner_job,
    input logic                          dma_wr_accept,
    input logic          [DMA_SEQ_W-1:0] dma_wr_accept_seq,
    input jm_dma_queue_e                 dma_wr_accept_source,
    input jm_job_t                       dma_wr_accept_job,
    input logic                          dma_wr_span_push,
    input logic          [DMA_SEQ_W-1:0] dma_wr_span_seq,
    input logic                          dma_wr_span_pop,
    input logic                          dma_wr_read_load
);

  localparam int unsigned REGIONS = 1 << SB_REGION_W;
  localparam int unsigned LINE_OFS_W = $clog2(jm_spad_line_bytes(BUILD));
  localparam int unsigned SPAN_DEPTH = 8;
  localparam int unsigned SEQS = 1 << DMA_SEQ_W;
  localparam int unsigned ITEMS = 3;

  typedef logic [REGIONS-1:0] region_set_t;
  typedef logic [SPAD_ADDR_W:0] byte_addr_t;

  // region numbers of the ranges that no unit releases early
  localparam int unsigned REGION_MM_C = 2;
  localparam int unsigned REGION_MM_VECTORS = 5;
  localparam int unsigned REGION_MM_STAGING = 6;
  localparam int unsigned REGION_PP_SOURCE = 0;
  localparam int unsigned REGION_PP_DEST = 1;
  localparam int unsigned REGION_PP_ROW_VALUES = 2;
  localparam int unsigned REGION_PP_REDUCTIONS = 3;
  localparam int unsigned REGION_PP_VECTORS = 5;

  localparam region_set_t MM_STAGING = region_set_t'(1) << REGION_MM_STAGING;
  localparam region_set_t FEED_ACT_REGIONS = (region_set_t'(1) << REGION_MM_A) | MM_STAGING;
  localparam region_set_t FEED_WT_REGIONS = (region_set_t'(1) << REGION_MM_B) |
      (region_set_t'(1) << REGION_MM_B_SCALE) | MM_STAGING;
  localparam region_set_t FEED_SCALE_REGIONS = region_set_t'(1) << REGION_MM_A_SCALE;
  localparam region_set_t DMA_REGIONS = region_set_t'(1) << REGION_DMA_SPAD;
  localparam region_set_t DRAIN_WRITE_REGIONS = (region_set_t'(1) << REGION_MM_C) | MM_STAGING;
  localparam region_set_t DRAIN_READ_REGIONS = region_set_t'(1) << REGION_MM_VECTORS;
  localparam region_set_t PP_WRITE_REGIONS = (region_set_t'(1) << REGION_PP_DEST) |
      (region_set_t'(1) << REGION_PP_REDUCTIONS);
  localparam region_set_t PP_READ_REGIONS = (region_set_t'(1) << REGION_PP_SOURCE) |
      (region_set_t'(1) << REGION_PP_ROW_VALUES) | (region_set_t'(1) << REGION_PP_VECTORS);

  // ranges held per command and region, as the scoreboard sees its ports
  logic [IDS-1:0] live_q;
  logic [IDS-1:0][REGIONS-1:0] held_q;
  logic [IDS-1:0][REGIONS-1:0][SPAD_ADDR_W-1:0] base_q;
  logic [IDS-1:0][REGIONS-1:0][SPAD_ADDR_W:0] end_q;
  logic [IDS-1:0] cleared;

  always_comb begin
    cleared = cmd_sb_flush_valid ? cmd_sb_flush_ids : '0;
    for (int r = 0; r < RELEASES; r++) begin
      if (release_valid[r] && release_all[r]) cleared[release_id[r]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      held_q <= '0;
      base_q <= '0;
      end_q  <= '0;
    end else begin
      for (int r = 0; r < RELEASES; r++) begin
        if (release_valid[r] && !release_all[r]) held_q[release_id[r]][release_region[r]] <= 1'b0;
      end
      for (int i = 0; i < IDS; i++) begin
        if (cleared[i]) begin
          live_q[i] <= 1'b0;
          held_q[i] <= '0;
        end
      end
      if (cmd_sb_reg_valid && sb_cmd_reg_ready) begin
        live_q[cmd_sb_reg_id] <= 1'b1;
        if (cmd_sb_reg_used) begin
          held_q[cmd_sb_reg_id][cmd_sb_reg_region] <= 1'b1;
          base_q[cmd_sb_reg_id][cmd_sb_reg_region] <= cmd_sb_reg_base;
          end_q[cmd_sb_reg_id][cmd_sb_reg_region]  <= cmd_sb_reg_end;
        end
      end
      for (int i = 0; i < IDS; i++) begin
        if (cmd_sb_flush_valid && cmd_sb_flush_ids[i]) begin
          live_q[i] <= 1'b0;
          held_q[i] <= '0;
        end
      end
    end
  end

  function automatic logic line_held(logic [CMD_ID_W-1:0] id, region_set_t regions,
                                     logic [LINE_ADDR_W-1:0] line);
    byte_addr_t line_start = byte_addr_t'(line) << LINE_OFS_W;
    byte_addr_t line_end = line_start + byte_addr_t'(1 << LINE_OFS_W);
    logic held = 1'b0;
    for (int r = 0; r < REGIONS; r++) begin
      if (regions[r] && held_q[id][r] && (byte_addr_t'(base_q[id][r]) < line_end) &&
          (end_q[id][r] > line_start)) begin
        held = 1'b1;
      end
    end
    return held;
  endfunction

  // After a failed completion the engines of that command run on until the drain aborts them,
  // while its ranges are already released, so the checks rest until the abort has ended.
  logic failed_q;
  logic failing;
  logic checking;

  assign failing = (seq_cmd_done_valid && seq_cmd_done.error) ||
      (vpu_cmd_done_valid && vpu_cmd_done.error) || (dma_cmd_done_valid && dma_cmd_done.error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= 1'b0;
    end else if (cmd_eng_abort) begin
      failed_q <= 1'b0;
    end else if (failing) begin
      failed_q <= 1'b1;
    end
  end

  assign checking = !cmd_eng_abort && !failed_q && !failing;

  // region releases name a command whose ranges are still registered
  for (genvar r = 0; r < RELEASES; r++) begin : g_release
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[r] && !release_all[r] && !cmd_eng_abort |-> live_q[release_id[r]])
    else
      $error(
          "release port %0d frees region %0d of id %0d, which holds no registered command",
          r,
          release_region[r],
          release_id[r]
      );
  end

  // feeder requests, queued or in the reader, belong to a held range of their pass's command
  logic [(1<<PASS_SLOT_W)-1:0][CMD_ID_W-1:0] pass_id_q;
  logic [(1<<PASS_SLOT_W)-1:0][STAGE_COUNT_W-1:0] pass_end_q;
  logic [(1<<PASS_SLOT_W)-1:0] pass_a_staged_q;
  logic [(1<<PASS_SLOT_W)-1:0] pass_b_staged_q;

  always_ff @(posedge clk) begin
    if (feed_pass_push) begin
      pass_id_q[feed_push_slot] <= seq_cmd_id;
      pass_end_q[feed_push_slot] <= seq_rows_end;
      pass_a_staged_q[feed_push_slot] <= seq_a_staged;
      pass_b_staged_q[feed_push_slot] <= seq_b_staged;
    end
  end

  // A staged pass reads its buffer only while the credit of that buffer is out. A returned
  // credit covers every pass whose rows end at or below its mark.
  logic [STAGE_COUNT_W-1:0] a_freed_q;
  logic [STAGE_COUNT_W-1:0] b_freed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_freed_q <= '0;
      b_freed_q <= '0;
    end else if (cmd_eng_abort) begin
      a_freed_q <= '0;
      b_freed_q <= '0;
    end else begin
      if (seq_a_buffer_free) a_freed_q <= seq_a_buffer_mark;
      if (seq_b_buffer_free) b_freed_q <= seq_b_buffer_mark;
    end
  end

  function automatic logic buffer_out(logic [STAGE_COUNT_W-1:0] pass_end,
                                      logic [STAGE_COUNT_W-1:0] freed);
    logic [STAGE_COUNT_W-1:0] ahead = pass_end - freed;
    return !ahead[STAGE_COUNT_W-1] && (ahead != '0);
  endfunction

  localparam jm_spad_port_e FEED_SPAD_PORT[FEED_PORTS] = '{
      SPAD_FEED_ACT,
      SPAD_FEED_WT,
      SPAD_FEED_SCALE
  };
  localparam region_set_t FEED_REGIONS[FEED_PORTS] = '{
      FEED_ACT_REGIONS,
      FEED_WT_REGIONS,
      FEED_SCALE_REGIONS
  };

  for (genvar p = 0; p < FEED_PORTS; p++) begin : g_feed
    logic [ITEMS-1:0] item_valid;
    logic [ITEMS-1:0][LINE_ADDR_W-1:0] item_line;
    logic [ITEMS-1:0][PASS_SLOT_W-1:0] item_slot;

    jm_release_feed_port #(
        .LINE_ADDR_W(LINE_ADDR_W),
        .PASS_SLOT_W(PASS_SLOT_W)
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (cmd_eng_abort),
        .walk_slot   (feed_walk_slot[p]),
        .advance     (feed_advance[p]),
        .queue_count (feed_queue_count[p]),
        .queue_wr    (feed_queue_wr[p]),
        .queue_rd    (feed_queue_rd[p]),
        .queue_line0 (feed_queue_line0[p]),
        .queue_line1 (feed_queue_line1[p]),
        .reader_take (feed_reader_take[p]),
        .reader_valid(unit_spad_req_valid[FEED_SPAD_PORT[p]]),
        .reader_line (unit_spad_req[FEED_SPAD_PORT[p]].line),
        .item_valid  (item_valid),
        .item_line   (item_line),
        .item_slot   (item_slot)
    );

    for (genvar i = 0; i < ITEMS; i++) begin : g_item
      logic staged;
      logic [STAGE_COUNT_W-1:0] freed;

      assert property (@(posedge clk) disable iff (!rst_n) checking && item_valid[i] |-> line_held(
          pass_id_q[item_slot[i]], FEED_REGIONS[p], item_line[i]
      ))
      else
        $error(
            "feeder port %0d item %0d (2 is the reader) line %0h of id %0d lies in no held range of its command",
            p,
            i,
            item_line[i],
            pass_id_q[item_slot[i]]
        );

      // the scale port never reads a staging buffer
      assign staged = (p == 0) ? pass_a_staged_q[item_slot[i]] :
          (p == 1) && pass_b_staged_q[item_slot[i]];
      assign freed = (p == 0) ? a_freed_q : b_freed_q;

      assert property (@(posedge clk) disable iff (!rst_n)
          checking && item_valid[i] && staged |-> buffer_out(
          pass_end_q[item_slot[i]], freed
      ))
      else
        $error(
            "feeder port %0d item %0d (2 is the reader) line %0h reads a staging buffer whose credit was returned",
            p,
            i,
            item_line[i]
        );
    end
  end

  // DMA line writes belong to the oldest descriptor of the read engine
  region_set_t dma_rd_regions;

  assign dma_rd_regions = (dma_rd_owner_source == DMA_QUEUE_CMD) ? DMA_REGIONS : MM_STAGING;

  assert property (@(posedge clk) disable iff (!rst_n)
      checking && unit_spad_req_valid[SPAD_DMA_WR] |-> dma_rd_owner_valid &&
      line_held(
      dma_rd_owner_job.id, dma_rd_regions, unit_spad_req[SPAD_DMA_WR].line
  ))
  else
    $error(
        "DMA write of line %0h for id %0d lies in no held range of its command",
        unit_spad_req[SPAD_DMA_WR].line,
        dma_rd_owner_job.id
    );

  // DMA line reads follow their spans, each span carries the number of its descriptor
  typedef struct packed {
    jm_dma_queue_e source;
    logic [CMD_ID_W-1:0] id;
  } owner_t;

  owner_t owner_q[SEQS];
  logic [SPAN_DEPTH-1:0][DMA_SEQ_W-1:0] span_seq_q;
  logic [$clog2(SPAN_DEPTH)-1:0] span_wr_q;
  logic [$clog2(SPAN_DEPTH)-1:0] span_rd_q;
  logic [DMA_SEQ_W-1:0] read_seq_q;
  owner_t read_owner;

  always_ff @(posedge clk) begin
    if (dma_wr_accept) begin
      owner_q[dma_wr_accept_seq] <= '{source: dma_wr_accept_source, id: dma_wr_accept_job.id};
    end
    if (dma_wr_span_push) begin
      span_seq_q[span_wr_q] <= dma_wr_span_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_wr_q  <= '0;
      span_rd_q  <= '0;
      read_seq_q <= '0;
    end else begin
      if (dma_wr_span_push) span_wr_q <= span_wr_q + 1'b1;
      if (dma_wr_span_pop) span_rd_q <= span_rd_q + 1'b1;
      if (dma_wr_read_load) read_seq_q <= span_seq_q[span_rd_q];
    end
  end

  assign read_owner = owner_q[read_seq_q];

  assert property (@(posedge clk) disable iff (!rst_n)
      checking && unit_spad_req_valid[SPAD_DMA_RD] |-> line_held(
      read_owner.id,
      (read_owner.source == DMA_QUEUE_CMD) ? DMA_REGIONS : MM_STAGING,
      unit_spad_req[SPAD_DMA_RD].line
  ))
  else
    $error(
        "DMA read of line %0h for id %0d lies in no held range of its command",
        unit_spad_req[SPAD_DMA_RD].line,
        read_owner.id
    );

  // drains belong to a matmul in the sequencer, post-processes to one in the post-processor
  logic [IDS-1:0] mm_running_q;
  logic [IDS-1:0] pp_running_q;
  logic vpu_write_held;
  logic vpu_read_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mm_running_q <= '0;
      pp_running_q <= '0;
    end else if (cmd_eng_abort) begin
      mm_running_q <= '0;
      pp_running_q <= '0;
    end else begin
      if (seq_cmd_done_valid) mm_running_q[seq_cmd_done.job.id] <= 1'b0;
      if (vpu_cmd_done_valid) pp_running_q[vpu_cmd_done.job.id] <= 1'b0;
      if (cmd_seq_mm_take) mm_running_q[cmd_seq_mm_job.id] <= 1'b1;
      if (cmd_vpu_pp_take) pp_running_q[cmd_vpu_pp_job.id] <= 1'b1;
    end
  end

  always_comb begin
    vpu_write_held = 1'b0;
    vpu_read_held  = 1'b0;
    for (int i = 0; i < IDS; i++) begin
      if (mm_running_q[i]) begin
        vpu_write_held |= line_held(
            CMD_ID_W'(i), DRAIN_WRITE_REGIONS, unit_spad_req[SPAD_PP_WR].line
        );
        vpu_read_held |= line_held(
            CMD_ID_W'(i), DRAIN_READ_REGIONS, unit_spad_req[SPAD_PP_RD].line
        );
      end
      if (pp_running_q[i]) begin
        vpu_write_held |= line_held(CMD_ID_W'(i), PP_WRITE_REGIONS, unit_spad_req[SPAD_PP_WR].line);
        vpu_read_held |= line_held(CMD_ID_W'(i), PP_READ_REGIONS, unit_spad_req[SPAD_PP_RD].line);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      checking && unit_spad_req_valid[SPAD_PP_WR] |-> vpu_write_held)
  else
    $error(
        "post-processor write of line %0h lies in no held range of a running command",
        unit_spad_req[SPAD_PP_WR].line
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      checking && unit_spad_req_valid[SPAD_PP_RD] |-> vpu_read_held)
  else
    $error(
        "post-processor read of line %0h lies in no held range of a running command",
        unit_spad_req[SPAD_PP_RD].line
    );

endmodule
