module jm_dma_wr_buf
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e   BUILD        = JM_BUILD_LARGE,
    parameter int unsigned BUFFER_BEATS = 3 * jm_dma_wr_burst_beats(BUILD)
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
  localparam int unsigned BEAT_PTR_W = $clog2(BUFFER_BEATS);
  localparam int unsigned BEAT_CNT_W = $clog2(BUFFER_BEATS + 1);
  // Behind a burst of b beats W trails the fill by b + 1 beats, each of which can be a burst of
  // its own, so one beat per cycle needs b + 2 entries. Eight cover bursts of up to six beats.
  localparam int unsigned BURSTS = 8;
  localparam int unsigned BURST_IDX_W = $clog2(BURSTS);
  // descriptor ends without a response queue behind a full window of writes
  localparam int unsigned TRACK_DEPTH = AXI_MAX_WRITES + 8;
  localparam int unsigned OUT_CNT_W = $clog2(AXI_MAX_WRITES + 1);

  typedef logic [BEAT_PTR_W-1:0] beat_ptr_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;
  // burst pointers carry a wrap bit, which needs BURSTS to be a power of two
  typedef logic [BURST_IDX_W:0] burst_ptr_t;

  typedef struct packed {
    logic token;
    logic desc_end;
    logic [DMA_SEQ_W-1:0] seq;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } burst_meta_t;

  typedef struct packed {
    logic response;
    logic desc_end;
    logic [DMA_SEQ_W-1:0] seq;
    logic [AXI_ADDR_W-1:0] addr;
  } track_t;

  // beat ring and burst queue
  logic [BUS_BYTES*8-1:0] data_q[BUFFER_BEATS];
  logic [BUS_BYTES-1:0] strb_q[BUFFER_BEATS];
  burst_meta_t burst_q[BURSTS];
  logic [BURSTS-1:0] send_data_q;
  beat_ptr_t fill_ptr_q;
  beat_ptr_t read_ptr_q;
  beat_cnt_t beats_q;
  burst_ptr_t push_ptr_q;
  burst_ptr_t aw_ptr_q;
  burst_ptr_t w_ptr_q;
  logic [BURST_IDX_W-1:0] push_entry;
  logic [BURST_IDX_W-1:0] aw_entry;
  logic [BURST_IDX_W-1:0] w_entry;
  logic [AXI_LEN_W-1:0] w_beat_q;

  logic fill;
  logic fill_data;
  logic fill_end;
  logic beat_room;
  logic burst_room;
  beat_cnt_t beats_freed;

  logic aw_valid_q;
  jm_axi_addr_t aw_q;
  burst_ptr_t aw_burst_q;
  logic aw_pending;
  logic aw_free;
  logic aw_step;
  logic aw_issue;
  logic [OUT_CNT_W-1:0] outstanding_q;
  burst_meta_t aw_meta;

  logic w_valid_q;
  axi_w_t w_q;
  logic [AXI_LEN_W-1:0] w_len;
  logic w_token;
  logic w_active;
  logic w_send_data;
  logic w_last;
  logic w_free;
  logic w_blocked;
  logic w_release;
  logic w_drop;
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

  function automatic beat_ptr_t beat_advance(beat_ptr_t ptr, beat_cnt_t count);
    logic [BEAT_CNT_W:0] sum;
    sum = (BEAT_CNT_W + 1)'(ptr) + (BEAT_CNT_W + 1)'(count);
    if (sum >= (BEAT_CNT_W + 1)'(BUFFER_BEATS)) begin
      sum = sum - (BEAT_CNT_W + 1)'(BUFFER_BEATS);
    end
    return BEAT_PTR_W'(sum);
  endfunction

  assign push_entry = push_ptr_q[BURST_IDX_W-1:0];
  assign aw_entry = aw_ptr_q[BURST_IDX_W-1:0];
  assign w_entry = w_ptr_q[BURST_IDX_W-1:0];

  // fill side, a burst joins the queue with its last beat
  assign beat_room = (beats_q != BEAT_CNT_W'(BUFFER_BEATS));
  assign burst_room = (push_ptr_q != {~w_ptr_q[BURST_IDX_W], w_ptr_q[BURST_IDX_W-1:0]});
  assign beat_ready = beat_room && burst_room;
  assign fill = beat_valid && beat_ready;
  assign fill_data = fill && !beat.token;
  assign fill_end = fill && (beat.token || beat.last);

  always_ff @(posedge clk) begin
    if (fill_data) begin
      data_q[fill_ptr_q] <= beat.data;
      strb_q[fill_ptr_q] <= beat.strb;
    end
    if (fill_end) begin
      burst_q[push_entry] <= '{
          token: beat.token,
          desc_end: beat.desc_end,
          seq: beat.seq,
          addr: beat.addr,
          len: beat.len
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr_q <= '0;
      push_ptr_q <= '0;
    end else if (fill) begin
      if (!beat.token) begin
        fill_ptr_q <= beat_advance(fill_ptr_q, BEAT_CNT_W'(1));
      end
      if (beat.token || beat.last) begin
        push_ptr_q <= push_ptr_q + 1'b1;
      end
    end
  end

  // address side, a failing or aborted descriptor sends nothing more
  // A held burst waits rather than being skipped, because its descriptor may still complete
  // before the abort reaches the engine.
  assign aw_pending = (aw_ptr_q != push_ptr_q);
  assign aw_meta = burst_q[aw_entry];
  assign aw_free = !aw_valid_q || dma_axi_aw_ready;
  assign aw_issue = !aw_meta.token && !abort && !(fail_valid && (fail_seq == aw_meta.seq));
  assign aw_step = aw_pending && track_in_ready &&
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
      aw_burst_q <= '0;
    end else if (aw_free) begin
      aw_valid_q <= aw_step && aw_issue;
      if (aw_step && aw_issue) begin
        aw_q.addr  <= aw_meta.addr;
        aw_q.len   <= aw_meta.len;
        aw_q.size  <= 3'(cfg::AXI_SIZE);
        aw_burst_q <= aw_ptr_q;
      end
    end
  end

  assign dma_axi_aw_valid = aw_valid_q;
  assign dma_axi_aw = aw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q <= '0;
      send_data_q <= '0;
    end else if (aw_step) begin
      aw_ptr_q <= aw_ptr_q + 1'b1;
      send_data_q[aw_entry] <= aw_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if ((aw_step && aw_issue) != b_take) begin
      outstanding_q <= b_take ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
    end
  end

  // data side, a burst streams from the cycle its own AW is accepted, so W never leads AW
  // The beats of a dropped burst are skipped in the cycle it reaches the head.
  assign w_len = burst_q[w_entry].len;
  assign w_token = burst_q[w_entry].token;
  assign w_active = (w_ptr_q != aw_ptr_q);
  assign w_send_data = send_data_q[w_entry];
  assign w_last = (w_beat_q == w_len);
  assign w_free = !w_valid_q || dma_axi_w_ready;
  assign w_blocked = aw_valid_q && !dma_axi_aw_ready && (aw_burst_q == w_ptr_q);
  assign w_send = w_active && w_send_data && !w_blocked && w_free;
  assign w_drop = w_active && !w_send_data && !w_token;
  assign w_release = w_active && (!w_send_data || (w_send && w_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_q <= '0;
      w_ptr_q <= '0;
      w_beat_q <= '0;
      read_ptr_q <= '0;
    end else begin
      if (w_free) begin
        w_valid_q <= w_send;
        if (w_send) begin
          w_q.data <= data_q[read_ptr_q];
          w_q.strb <= strb_q[read_ptr_q];
          w_q.last <= w_last;
        end
      end
      if (w_send || w_drop) begin
        read_ptr_q <= beat_advance(read_ptr_q, beats_freed);
      end
      if (w_release) begin
        w_ptr_q  <= w_ptr_q + 1'b1;
        w_beat_q <= '0;
      end else if (w_send) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  assign dma_axi_w_valid = w_valid_q;
  assign dma_axi_w = w_q;

  // beats in the ring
  assign beats_freed = w_drop ? BEAT_CNT_W'(w_len) + 1'b1 : BEAT_CNT_W'(w_send);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else if (fill_data || w_send || w_drop) begin
      beats_q <= beats_q + BEAT_CNT_W'(fill_data) - beats_freed;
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
