module jm_dma_wr_buf
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e   BUILD       = JM_BUILD_LARGE,
    parameter int unsigned BURST_BEATS = jm_dma_wr_burst_beats(BUILD)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic hold,

    input  logic                         beat_valid,
    output logic                         beat_ready,
    input  jm_dma_cfg#(BUILD)::wr_beat_t beat,

    output logic         dma_axi_aw_valid,
    input  logic         dma_axi_aw_ready,
    output jm_axi_addr_t dma_axi_aw,

    output logic                   dma_axi_w_valid,
    input  logic                   dma_axi_w_ready,
    output jm_cfg#(BUILD)::axi_w_t dma_axi_w,

    input  logic      axi_dma_b_valid,
    output logic      axi_dma_b_ready,
    input  jm_axi_b_t axi_dma_b,

    output logic     done_valid,
    input  logic     done_ready,
    output jm_done_t done,

    output logic                 fail_valid,
    output logic [DMA_SEQ_W-1:0] fail_seq
);

  typedef jm_cfg#(BUILD) cfg;
  typedef jm_dma_cfg#(BUILD) dcfg;
  typedef cfg::axi_w_t axi_w_t;
  typedef dcfg::wr_beat_t wr_beat_t;

  localparam int unsigned BUS_BYTES = dcfg::BUS_BYTES;
  localparam int unsigned BEAT_IDX_W = $clog2(BURST_BEATS);
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  // descriptor ends without a response queue behind a full window of writes
  localparam int unsigned TRACK_DEPTH = AXI_MAX_WRITES + 8;
  localparam int unsigned OUT_CNT_W = $clog2(AXI_MAX_WRITES + 1);

  typedef struct packed {
    logic token;
    logic desc_end;
    logic [DMA_SEQ_W-1:0] seq;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } slot_meta_t;

  typedef struct packed {
    logic response;
    logic desc_end;
    logic [DMA_SEQ_W-1:0] seq;
    logic [AXI_ADDR_W-1:0] addr;
  } track_t;

  // slot occupancy, filled in order, sent in order
  logic [SLOTS-1:0] full_q;
  logic [SLOTS-1:0] sending_q;
  logic [SLOTS-1:0] send_data_q;
  slot_meta_t [SLOTS-1:0] slot_meta_q;
  logic [SLOT_IDX_W-1:0] fill_ptr_q;
  logic [SLOT_IDX_W-1:0] aw_ptr_q;
  logic [SLOT_IDX_W-1:0] w_ptr_q;
  logic [BEAT_IDX_W-1:0] fill_index_q;
  logic [BEAT_IDX_W-1:0] w_index_q;

  logic fill;
  logic [SLOTS-1:0][BUS_BYTES*8-1:0] slot_read_data;
  logic [SLOTS-1:0][BUS_BYTES-1:0] slot_read_strb;

  logic aw_valid_q;
  jm_axi_addr_t aw_q;
  logic [SLOT_IDX_W-1:0] aw_slot_q;
  logic aw_free;
  logic aw_step;
  logic aw_issue;
  logic [OUT_CNT_W-1:0] outstanding_q;
  slot_meta_t aw_meta;

  logic w_valid_q;
  axi_w_t w_q;
  logic w_free;
  logic w_blocked;
  logic w_release;
  logic w_send;

  logic track_in_ready;
  track_t track_in;
  logic track_valid;
  logic track_pop;
  logic track_free;
  track_t track_head;
  logic [$clog2(TRACK_DEPTH+1)-1:0] track_count;
  logic b_take;
  jm_dma_status_t status_q;
  jm_dma_status_t status_now;
  logic [DMA_SEQ_W-1:0] status_seq_q;

  function automatic logic [SLOT_IDX_W-1:0] next_slot(logic [SLOT_IDX_W-1:0] slot);
    return (slot == SLOT_IDX_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // fill side
  assign beat_ready = !full_q[fill_ptr_q] && !sending_q[fill_ptr_q];
  assign fill = beat_valid && beat_ready;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [BUS_BYTES*8-1:0] data_q[BURST_BEATS];
    logic [  BUS_BYTES-1:0] strb_q[BURST_BEATS];

    always_ff @(posedge clk) begin
      if (fill && !beat.token && (fill_ptr_q == SLOT_IDX_W'(slot))) begin
        data_q[fill_index_q] <= beat.data;
        strb_q[fill_index_q] <= beat.strb;
      end
    end

    assign slot_read_data[slot] = data_q[w_index_q];
    assign slot_read_strb[slot] = strb_q[w_index_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr_q   <= '0;
      fill_index_q <= '0;
      slot_meta_q  <= '0;
    end else if (fill) begin
      if (beat.token || beat.last) begin
        fill_ptr_q <= next_slot(fill_ptr_q);
        fill_index_q <= '0;
        slot_meta_q[fill_ptr_q] <= '{
            token: beat.token,
            desc_end: beat.desc_end,
            seq: beat.seq,
            addr: beat.addr,
            len: beat.len
        };
      end else begin
        fill_index_q <= fill_index_q + 1'b1;
      end
    end
  end

  // address side, a failing or aborted descriptor sends nothing more
  // A held slot waits rather than being skipped, because its descriptor may still complete
  // before the abort reaches the engine.
  assign aw_meta = slot_meta_q[aw_ptr_q];
  assign aw_free = !aw_valid_q || dma_axi_aw_ready;
  assign aw_issue = !aw_meta.token && !abort && !(fail_valid && (fail_seq == aw_meta.seq));
  assign aw_step = full_q[aw_ptr_q] && track_in_ready &&
      (!aw_issue || (aw_free && !hold && (outstanding_q < OUT_CNT_W'(AXI_MAX_WRITES))));

  always_comb begin
    track_in.response = aw_issue;
    track_in.desc_end = aw_meta.desc_end;
    track_in.seq = aw_meta.seq;
    track_in.addr = aw_meta.addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_slot_q <= '0;
    end else if (aw_free) begin
      aw_valid_q <= aw_step && aw_issue;
      if (aw_step && aw_issue) begin
        aw_q.addr <= aw_meta.addr;
        aw_q.len  <= aw_meta.len;
        aw_q.size <= 3'(cfg::AXI_SIZE);
        aw_slot_q <= aw_ptr_q;
      end
    end
  end

  assign dma_axi_aw_valid = aw_valid_q;
  assign dma_axi_aw = aw_q;

  // data side, a slot streams from the cycle its own AW is accepted, so W never leads AW
  assign w_free = !w_valid_q || dma_axi_w_ready;
  assign w_blocked = aw_valid_q && !dma_axi_aw_ready && (aw_slot_q == w_ptr_q);
  assign w_send = sending_q[w_ptr_q] && send_data_q[w_ptr_q] && !w_blocked && w_free;
  assign w_release = sending_q[w_ptr_q] &&
      (!send_data_q[w_ptr_q] || (w_send && (AXI_LEN_W'(w_index_q) == slot_meta_q[w_ptr_q].len)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_q <= '0;
      w_ptr_q <= '0;
      w_index_q <= '0;
    end else begin
      if (w_free) begin
        w_valid_q <= w_send;
        if (w_send) begin
          w_q.data <= slot_read_data[w_ptr_q];
          w_q.strb <= slot_read_strb[w_ptr_q];
          w_q.last <= (AXI_LEN_W'(w_index_q) == slot_meta_q[w_ptr_q].len);
        end
      end
      if (w_release) begin
        w_ptr_q   <= next_slot(w_ptr_q);
        w_index_q <= '0;
      end else if (w_send) begin
        w_index_q <= w_index_q + 1'b1;
      end
    end
  end

  assign dma_axi_w_valid = w_valid_q;
  assign dma_axi_w = w_q;

  // slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
      sending_q <= '0;
      send_data_q <= '0;
      aw_ptr_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (fill && (beat.token || beat.last) && (fill_ptr_q == SLOT_IDX_W'(slot))) begin
          full_q[slot] <= 1'b1;
        end
        if (aw_step && (aw_ptr_q == SLOT_IDX_W'(slot))) begin
          full_q[slot] <= 1'b0;
          sending_q[slot] <= 1'b1;
          send_data_q[slot] <= aw_issue;
        end
        if (w_release && (w_ptr_q == SLOT_IDX_W'(slot))) begin
          sending_q[slot] <= 1'b0;
        end
      end
      if (aw_step) begin
        aw_ptr_q <= next_slot(aw_ptr_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if ((aw_step && aw_issue) != b_take) begin
      outstanding_q <= b_take ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
    end
  end

  // response tracking in AW order
  jm_fifo #(
      .T(track_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_step),
      .in_ready (track_in_ready),
      .in_data  (track_in),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_head),
      .count    (track_count)
  );

  assign track_free = !track_head.desc_end || done_ready;
  assign axi_dma_b_ready = track_valid && track_head.response && track_free;
  assign b_take = axi_dma_b_valid && axi_dma_b_ready;
  assign track_pop = track_valid && track_free && (!track_head.response || axi_dma_b_valid);

  always_comb begin
    status_now = status_q;
    if (b_take && axi_dma_b.resp[1] && !status_q.error) begin
      status_now.error = 1'b1;
      status_now.cause = (axi_dma_b.resp == AXI_RESP_SLVERR) ? CAUSE_WRITE_SLVERR :
          CAUSE_WRITE_DECERR;
      status_now.addr = track_head.addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      status_seq_q <= '0;
    end else if (track_pop) begin
      status_q <= track_head.desc_end ? '0 : status_now;
      status_seq_q <= track_head.seq;
    end
  end

  assign fail_valid = status_q.error;
  assign fail_seq   = status_seq_q;

  always_comb begin
    done_valid = track_pop && track_head.desc_end;
    done = '0;
    done.error = status_now.error;
    done.cause = status_now.cause;
    done.addr = status_now.addr;
  end

  /* verilator lint_off UNUSED */
  // occupancy is checked by the bound fifo checkers
  logic unused_count;
  assign unused_count = ^track_count;
  /* verilator lint_on UNUSED */

endmodule
