module jm_dma_rd_pack
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic                                          meta_valid,
    output logic                                          meta_ready,
    input  jm_dma_cfg#(BUILD)::rd_meta_t                  meta,
    input  logic                         [AXI_ADDR_W-1:0] burst_addr,

    input  logic                   axi_dma_r_valid,
    output logic                   axi_dma_r_ready,
    input  jm_cfg#(BUILD)::axi_r_t axi_dma_r,

    output logic                      dma_spad_wr_valid,
    input  logic                      spad_dma_wr_ready,
    output jm_cfg#(BUILD)::spad_req_t dma_spad_wr,

    output logic     done_valid,
    input  logic     done_ready,
    output jm_done_t done,

    output logic                 hold_issue,
    output logic                 fail_valid,
    output logic [DMA_SEQ_W-1:0] fail_seq,
    output logic                 burst_retire
);

  typedef jm_cfg#(BUILD) cfg;
  typedef jm_dma_cfg#(BUILD) dcfg;
  typedef cfg::axi_r_t axi_r_t;
  typedef dcfg::rd_meta_t rd_meta_t;

  localparam int unsigned BUS_BYTES = dcfg::BUS_BYTES;
  localparam int unsigned BUS_OFS_W = dcfg::BUS_OFS_W;
  localparam int unsigned LINE_BYTES = dcfg::LINE_BYTES;
  localparam int unsigned LINE_OFS_W = dcfg::LINE_OFS_W;
  localparam int unsigned LINE_ADDR_W = dcfg::LINE_ADDR_W;
  localparam int unsigned SPAD_AW = dcfg::SPAD_AW;
  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned SKID_DEPTH = 2;

  // beat after the response stage
  typedef struct packed {
    logic beat;
    logic done;
    jm_dma_status_t status;
    logic [BUS_BYTES*8-1:0] data;
    logic [LINE_OFS_W-1:0] offset;
    logic [LINE_ADDR_W-1:0] line;
    logic [BUS_OFS_W-1:0] first_byte;
    logic [BUS_OFS_W-1:0] last_byte;
    logic drop;
    logic row_first;
    logic row_last;
  } beat_t;

  // beat placed in line alignment
  typedef struct packed {
    logic beat;
    logic done;
    jm_dma_status_t status;
    logic [LINE_BYTES*8-1:0] data;
    logic [LINE_BYTES-1:0] cur_mask;
    logic [LINE_BYTES-1:0] spill_mask;
    logic [LINE_ADDR_W-1:0] line;
    logic ends_line;
    logic row_first;
    logic row_last;
  } placed_t;

  typedef struct packed {
    logic write;
    logic done;
    jm_dma_status_t status;
    cfg::spad_req_t req;
  } out_t;

  logic r_valid;
  logic r_pop;
  axi_r_t r_head;
  logic [$clog2(SKID_DEPTH+1)-1:0] r_count;
  logic error_enter;
  logic error_leave;
  logic [$clog2(SKID_DEPTH+1)-1:0] error_beats_q;

  logic advance;
  logic take_marker;
  logic take_beat;
  logic beat_first_q;
  logic [SPAD_AW-1:0] beat_pos_q;
  logic [SPAD_AW-1:0] beat_pos;
  logic beat_error;
  logic desc_done;
  jm_dma_status_t status_q;
  jm_dma_status_t status_now;
  logic [DMA_SEQ_W-1:0] status_seq_q;

  logic a_valid_q;
  beat_t a_q;
  beat_t a_next;
  logic b_valid_q;
  placed_t b_q;
  placed_t b_next;

  logic [LINE_BYTES*8-1:0] replicated;
  logic [LINE_OFS_W-1:0] rel;

  logic [LINE_BYTES*8-1:0] asm_data_q;
  logic [LINE_BYTES-1:0] asm_mask_q;
  logic [LINE_BYTES*8-1:0] merged_data;
  logic [LINE_BYTES-1:0] merged_mask;
  logic need_flush;
  logic emit_line;

  logic out_push;
  logic out_ready;
  out_t out_entry;
  logic spill_push;
  out_t spill_entry;
  logic out_valid;
  logic out_pop;
  logic out_free;
  out_t out_head;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  // response skid
  jm_fifo #(
      .T(axi_r_t),
      .DEPTH(SKID_DEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (axi_dma_r_valid),
      .in_ready (axi_dma_r_ready),
      .in_data  (axi_dma_r),
      .out_valid(r_valid),
      .out_ready(r_pop),
      .out_data (r_head),
      .count    (r_count)
  );

  // an error beat still in the skid holds every new burst until its descriptor is known
  assign error_enter = axi_dma_r_valid && axi_dma_r_ready && axi_dma_r.resp[1];
  assign error_leave = take_beat && r_head.resp[1];
  assign hold_issue  = (error_beats_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_beats_q <= '0;
    end else if (error_enter != error_leave) begin
      error_beats_q <= error_enter ? error_beats_q + 1'b1 : error_beats_q - 1'b1;
    end
  end

  assign advance = out_ready;

  // response stage
  assign take_marker = advance && meta_valid && meta.marker;
  assign take_beat = advance && meta_valid && !meta.marker && r_valid;
  assign r_pop = take_beat;
  assign meta_ready = take_marker || (take_beat && r_head.last);
  assign burst_retire = take_beat && r_head.last;
  assign beat_pos = beat_first_q ? meta.position : beat_pos_q;
  assign beat_error = take_beat && r_head.resp[1];
  assign desc_done = take_marker || (take_beat && r_head.last && meta.desc_end);

  always_comb begin
    status_now = status_q;
    if (beat_error && !status_q.error) begin
      status_now.error = 1'b1;
      status_now.cause = (r_head.resp == AXI_RESP_SLVERR) ? CAUSE_READ_SLVERR : CAUSE_READ_DECERR;
      status_now.addr  = burst_addr;
    end
  end

  always_comb begin
    a_next = '0;
    a_next.beat = take_beat;
    a_next.done = desc_done;
    a_next.status = status_now;
    a_next.data = r_head.data;
    a_next.offset = beat_pos[LINE_OFS_W-1:0];
    a_next.line = beat_pos[SPAD_AW-1:LINE_OFS_W];
    a_next.row_first = beat_first_q && meta.row_first;
    a_next.row_last = r_head.last && meta.row_last;
    a_next.first_byte = a_next.row_first ? meta.first_byte : '0;
    a_next.last_byte = a_next.row_last ? meta.last_byte : '1;
    a_next.drop = abort || status_now.error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_first_q <= 1'b1;
      beat_pos_q <= '0;
      status_q <= '0;
      status_seq_q <= '0;
    end else if (take_beat || take_marker) begin
      if (take_beat) begin
        beat_first_q <= r_head.last;
        beat_pos_q   <= beat_pos + SPAD_AW'(BUS_BYTES);
      end
      if (desc_done) begin
        status_q <= '0;
      end else begin
        status_q <= status_now;
      end
      status_seq_q <= meta.seq;
    end
  end

  // failing descriptor, stops its address generator
  assign fail_valid = status_q.error;
  assign fail_seq   = status_seq_q;

  // placement stage, beat byte j lands on line byte (offset + j) mod LINE_BYTES
  assign replicated = {dcfg::LINE_COPIES{a_q.data}};

  always_comb begin
    b_next = '0;
    b_next.beat = a_q.beat;
    b_next.done = a_q.done;
    b_next.status = a_q.status;
    b_next.data = (replicated << (a_q.offset * 8)) |
        (replicated >> ((LINE_OFS_W + 1)'(LINE_BYTES) - {1'b0, a_q.offset}) * 8);
    b_next.line = a_q.line;
    b_next.ends_line = ({1'b0, a_q.offset} + (LINE_OFS_W + 1)'(BUS_BYTES)) >= (LINE_OFS_W + 1)'(LINE_BYTES);
    b_next.row_first = a_q.row_first;
    b_next.row_last = a_q.row_last;
    rel = '0;
    for (int unsigned position = 0; position < LINE_BYTES; position++) begin
      rel = LINE_OFS_W'(position) - a_q.offset;
      if ((rel < LINE_OFS_W'(BUS_BYTES - 1)) || (rel == LINE_OFS_W'(BUS_BYTES - 1))) begin
        if (a_q.beat && !a_q.drop && (BUS_OFS_W'(rel) >= a_q.first_byte) &&
            (BUS_OFS_W'(rel) <= a_q.last_byte)) begin
          if (LINE_OFS_W'(position) >= a_q.offset) begin
            b_next.cur_mask[position] = 1'b1;
          end else begin
            b_next.spill_mask[position] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= take_beat || take_marker;
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      a_q <= a_next;
      b_q <= b_next;
    end
  end

  // line assembly
  always_comb begin
    for (int unsigned position = 0; position < LINE_BYTES; position++) begin
      merged_data[position*8+:8] = b_q.cur_mask[position] ? b_q.data[position*8+:8] :
          asm_data_q[position*8+:8];
    end
    merged_mask = (b_q.row_first ? '0 : asm_mask_q) | b_q.cur_mask;
  end

  assign need_flush = b_q.row_last && (b_q.spill_mask != '0);
  assign emit_line  = b_q.ends_line || b_q.row_last;

  // a row that ends in a spill writes its last two lines in the same cycle
  always_comb begin
    out_push = 1'b0;
    out_entry = '0;
    spill_push = 1'b0;
    spill_entry = '0;
    if (advance && b_valid_q) begin
      out_entry.done = b_q.done && !need_flush;
      out_entry.status = b_q.status;
      out_entry.write = b_q.beat && emit_line && (merged_mask != '0);
      out_entry.req.write = 1'b1;
      out_entry.req.line = b_q.line;
      out_entry.req.mask = merged_mask;
      out_entry.req.data = merged_data;
      out_push = out_entry.write || out_entry.done;

      spill_push = b_q.beat && need_flush;
      spill_entry.write = 1'b1;
      spill_entry.done = b_q.done;
      spill_entry.status = b_q.status;
      spill_entry.req.write = 1'b1;
      spill_entry.req.line = b_q.line + 1'b1;
      spill_entry.req.mask = b_q.spill_mask;
      spill_entry.req.data = b_q.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_mask_q <= '0;
    end else if (advance && b_valid_q && b_q.beat) begin
      if (emit_line) begin
        asm_mask_q <= need_flush ? '0 : b_q.spill_mask;
      end else begin
        asm_mask_q <= merged_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && b_valid_q && b_q.beat) begin
      asm_data_q <= emit_line ? b_q.data : merged_data;
    end
  end

  // scratchpad writes and completions
  jm_dma_pair_fifo #(
      .T(out_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (out_push),
      .first_data  (out_entry),
      .second_valid(spill_push),
      .second_data (spill_entry),
      .in_ready    (out_ready),
      .out_valid   (out_valid),
      .out_ready   (out_pop),
      .out_data    (out_head),
      .count       (out_count)
  );

  // a completion waits for room in the ordering stage, and its line write waits with it
  assign out_free = !out_head.done || done_ready;
  assign dma_spad_wr_valid = out_valid && out_head.write && out_free;
  assign dma_spad_wr = out_head.req;
  assign out_pop = out_valid && out_free && (!out_head.write || spad_dma_wr_ready);

  always_comb begin
    done_valid = out_pop && out_head.done;
    done = '0;
    done.error = out_head.status.error;
    done.cause = out_head.status.cause;
    done.addr = out_head.status.addr;
  end

  /* verilator lint_off UNUSED */
  // occupancy is checked by the bound fifo checkers
  logic unused_counts;
  assign unused_counts = ^{r_count, out_count};
  /* verilator lint_on UNUSED */

endmodule
