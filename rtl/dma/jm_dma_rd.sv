module jm_dma_rd
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic hold,

    input logic    drop_valid,
    input jm_job_t drop_job,

    input  logic        job_valid,
    output logic        job_ready,
    input  jm_dma_job_t job,

    output logic         done_valid,
    input  logic         done_ready,
    output jm_dma_done_t done,
    output logic         idle,

    output logic         dma_axi_ar_valid,
    input  logic         dma_axi_ar_ready,
    output jm_axi_addr_t dma_axi_ar,

    input  logic                   axi_dma_r_valid,
    output logic                   axi_dma_r_ready,
    input  jm_cfg#(BUILD)::axi_r_t axi_dma_r,

    output logic                      dma_spad_wr_valid,
    input  logic                      spad_dma_wr_ready,
    output jm_cfg#(BUILD)::spad_req_t dma_spad_wr
);

  typedef jm_cfg#(BUILD) cfg;
  typedef jm_dma_cfg#(BUILD) dcfg;
  typedef dcfg::burst_t burst_t;
  typedef dcfg::rd_meta_t rd_meta_t;

  localparam int unsigned META_DEPTH = AXI_MAX_READS;
  localparam int unsigned OUT_CNT_W = $clog2(AXI_MAX_READS + 1);

  logic desc_valid;
  logic desc_ready;
  jm_dma_desc_t desc;
  logic [DMA_SEQ_W-1:0] desc_seq;
  jm_dma_queue_e owner_source;
  jm_job_t owner_job;
  logic intake_busy;

  logic burst_valid;
  logic burst_ready;
  burst_t burst;
  logic agen_busy;
  logic fail_valid;
  logic [DMA_SEQ_W-1:0] fail_seq;
  logic burst_drop;

  logic discard;
  logic issue;
  logic meta_push;
  logic meta_in_ready;
  rd_meta_t meta_in;
  logic meta_valid;
  logic meta_ready;
  rd_meta_t meta_head;
  logic [$clog2(META_DEPTH+1)-1:0] meta_count;
  logic addr_in_ready;
  logic [AXI_ADDR_W-1:0] addr_head;
  logic addr_valid;
  logic [$clog2(META_DEPTH+1)-1:0] addr_count;

  logic ar_valid_q;
  jm_axi_addr_t ar_q;
  logic ar_free;
  logic [OUT_CNT_W-1:0] outstanding_q;
  logic burst_retire;
  logic hold_issue;

  logic pack_done_valid;
  jm_done_t pack_done;

  jm_dma_intake u_intake (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job         (job),
      .desc_valid  (desc_valid),
      .desc_ready  (desc_ready),
      .desc        (desc),
      .desc_seq    (desc_seq),
      .retire      (pack_done_valid),
      .owner_source(owner_source),
      .owner_job   (owner_job),
      .busy        (intake_busy)
  );

  jm_dma_agen #(
      .BUILD(BUILD),
      .BURST_BYTES(dcfg::RD_BURST_BYTES)
  ) u_agen (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (desc_valid),
      .job_ready  (desc_ready),
      .job        (desc),
      .job_seq    (desc_seq),
      .abort      (abort),
      .fail_valid (fail_valid),
      .fail_seq   (fail_seq),
      .drop_valid (drop_valid),
      .drop_job   (drop_job),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst      (burst),
      .burst_drop (burst_drop),
      .busy       (agen_busy)
  );

  // burst issue, bursts of a failing or aborted descriptor are dropped
  assign discard = !burst.marker && (abort || (fail_valid && (fail_seq == burst.seq)) || burst_drop);
  assign ar_free = !ar_valid_q || dma_axi_ar_ready;
  assign issue = burst_valid && !burst.marker && !discard && !hold_issue && !hold && ar_free &&
      meta_in_ready && addr_in_ready && (outstanding_q < OUT_CNT_W'(AXI_MAX_READS));

  always_comb begin
    burst_ready = 1'b0;
    meta_push   = 1'b0;
    if (burst_valid) begin
      if (burst.marker || discard) begin
        meta_push   = burst.desc_end;
        burst_ready = meta_in_ready;
      end else begin
        meta_push   = issue;
        burst_ready = issue;
      end
    end
  end

  always_comb begin
    meta_in = '0;
    meta_in.marker = burst.marker || discard;
    meta_in.desc_end = burst.desc_end;
    meta_in.seq = burst.seq;
    meta_in.position = burst.position;
    meta_in.row_first = burst.row_first;
    meta_in.row_last = burst.row_last;
    meta_in.first_byte = burst.first_byte;
    meta_in.last_byte = burst.last_byte;
  end

  jm_fifo #(
      .T(rd_meta_t),
      .DEPTH(META_DEPTH)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (meta_push),
      .in_ready (meta_in_ready),
      .in_data  (meta_in),
      .out_valid(meta_valid),
      .out_ready(meta_ready),
      .out_data (meta_head),
      .count    (meta_count)
  );

  // issued burst addresses for error reports
  jm_fifo #(
      .T(logic [AXI_ADDR_W-1:0]),
      .DEPTH(META_DEPTH)
  ) u_addr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue),
      .in_ready (addr_in_ready),
      .in_data  (burst.addr),
      .out_valid(addr_valid),
      .out_ready(burst_retire),
      .out_data (addr_head),
      .count    (addr_count)
  );

  // address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (ar_free) begin
      ar_valid_q <= issue;
      if (issue) begin
        ar_q.addr <= burst.addr;
        ar_q.len  <= burst.len;
        ar_q.size <= 3'(cfg::AXI_SIZE);
      end
    end
  end

  assign dma_axi_ar_valid = ar_valid_q;
  assign dma_axi_ar = ar_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (issue != burst_retire) begin
      outstanding_q <= issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  jm_dma_rd_pack #(
      .BUILD(BUILD)
  ) u_pack (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .meta_valid       (meta_valid),
      .meta_ready       (meta_ready),
      .meta             (meta_head),
      .burst_addr       (addr_head),
      .axi_dma_r_valid  (axi_dma_r_valid),
      .axi_dma_r_ready  (axi_dma_r_ready),
      .axi_dma_r        (axi_dma_r),
      .dma_spad_wr_valid(dma_spad_wr_valid),
      .spad_dma_wr_ready(spad_dma_wr_ready),
      .dma_spad_wr      (dma_spad_wr),
      .done_valid       (pack_done_valid),
      .done_ready       (done_ready),
      .done             (pack_done),
      .hold_issue       (hold_issue),
      .fail_valid       (fail_valid),
      .fail_seq         (fail_seq),
      .burst_retire     (burst_retire)
  );

  // completion with the owner of the oldest descriptor
  always_comb begin
    done_valid = pack_done_valid;
    done.source = owner_source;
    done.done = pack_done;
    done.done.job = owner_job;
  end

  assign idle = !intake_busy && !agen_busy;

  /* verilator lint_off UNUSED */
  // occupancy is checked by the bound fifo checkers
  logic unused_counts;
  assign unused_counts = ^{meta_count, addr_count, addr_valid, burst.lines_none,
      burst.line_first, burst.line_last};
  /* verilator lint_on UNUSED */

endmodule
