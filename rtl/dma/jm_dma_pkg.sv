package jm_dma_pkg;
  import jm_pkg::*;

  localparam int unsigned DMA_QUEUES = 2;
  // descriptors between intake and done, per engine and per queue
  localparam int unsigned DMA_INFLIGHT = 96;
  localparam int unsigned DMA_ORDER_DEPTH = 96;
  localparam int unsigned DMA_HELD_DEPTH = 8;
  // sequence numbers must stay unique across every descriptor in flight
  localparam int unsigned DMA_SEQ_W = $clog2(DMA_INFLIGHT) + 1;
  // sequencer grants of one engine before a waiting command descriptor goes first
  localparam int unsigned DMA_SEQ_RUN = 4;

  // write bursts are 4,096 bits, a third of the write buffer
  function automatic int unsigned jm_dma_wr_burst_beats(jm_build_e build);
    return 4096 / jm_axi_data_bits(build);
  endfunction

  // queue index carried with a descriptor
  typedef enum logic {
    DMA_QUEUE_CMD = 1'b0,
    DMA_QUEUE_SEQ = 1'b1
  } jm_dma_queue_e;

  // descriptor as handed to an engine
  typedef struct packed {
    jm_dma_queue_e source;
    jm_dma_desc_t  desc;
  } jm_dma_job_t;

  // first error of a descriptor
  typedef struct packed {
    logic error;
    jm_cause_e cause;
    logic [AXI_ADDR_W-1:0] addr;
  } jm_dma_status_t;

  // completion from an engine, before queue ordering
  typedef struct packed {
    jm_dma_queue_e source;
    jm_done_t      done;
  } jm_dma_done_t;

  // build-dependent engine sizes and records, a class in its package as jm_cfg is
  /* verilator lint_off DECLFILENAME */
  // each engine uses its own subset of these constants
  /* verilator lint_off UNUSEDPARAM */
  virtual class jm_dma_cfg #(
      jm_build_e BUILD = JM_BUILD_LARGE
  );
    localparam int unsigned BUS_BYTES = jm_axi_data_bits(BUILD) / 8;
    localparam int unsigned BUS_OFS_W = $clog2(BUS_BYTES);
    localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
    localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
    localparam int unsigned SPAD_AW = $clog2(jm_spad_bytes(BUILD));
    localparam int unsigned LINE_ADDR_W = SPAD_AW - LINE_OFS_W;
    localparam int unsigned LINE_COPIES = LINE_BYTES / BUS_BYTES;

    localparam int unsigned WR_BURST_BEATS = jm_dma_wr_burst_beats(BUILD);
    localparam int unsigned WR_BURST_BYTES = WR_BURST_BEATS * BUS_BYTES;
    localparam int unsigned RD_BURST_BYTES = AXI_BURST_MAX_BYTES;

    // one burst, or a descriptor end without beats (marker)
    typedef struct packed {
      logic marker;
      logic desc_end;
      logic [DMA_SEQ_W-1:0] seq;
      logic [AXI_ADDR_W-1:0] addr;
      logic [AXI_LEN_W-1:0] len;
      logic [SPAD_AW-1:0] position;
      logic row_first;
      logic row_last;
      logic [BUS_OFS_W-1:0] first_byte;
      logic [BUS_OFS_W-1:0] last_byte;
      logic lines_none;
      logic [LINE_ADDR_W-1:0] line_first;
      logic [LINE_ADDR_W-1:0] line_last;
    } burst_t;

    // read burst as remembered until its data returns
    typedef struct packed {
      logic marker;
      logic desc_end;
      logic [DMA_SEQ_W-1:0] seq;
      logic [SPAD_AW-1:0] position;
      logic row_first;
      logic row_last;
      logic [BUS_OFS_W-1:0] first_byte;
      logic [BUS_OFS_W-1:0] last_byte;
    } rd_meta_t;

    // scratchpad line range read for one write burst
    typedef struct packed {
      logic [LINE_ADDR_W-1:0] first;
      logic [LINE_ADDR_W-1:0] last;
    } line_span_t;

    // write beat in memory alignment, or a descriptor end (token)
    typedef struct packed {
      logic token;
      logic last;
      logic [BUS_BYTES*8-1:0] data;
      logic [BUS_BYTES-1:0] strb;
      logic desc_end;
      logic [DMA_SEQ_W-1:0] seq;
      logic [AXI_ADDR_W-1:0] addr;
      logic [AXI_LEN_W-1:0] len;
    } wr_beat_t;
  endclass
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on DECLFILENAME */

endpackage
