package jm_cmd_pkg;
  import jm_pkg::*;

  localparam int unsigned PREFETCH_DEPTH = 8;
  localparam int unsigned RETIRE_DEPTH = 1 << CMD_ID_W;
  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned RECORD_STAGE = 2;
  localparam int unsigned RECORD_STAGE_W = $clog2(RECORD_STAGE + 1);
  localparam int unsigned RQ_COUNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam int unsigned REC_COUNT_W = $clog2(RECORD_DEPTH + RECORD_STAGE + 1);
  localparam int unsigned CMD_ENGINES = 3;
  localparam int unsigned DMA_QUEUE_DEPTH = 4;
  localparam int unsigned MM_QUEUE_DEPTH = 2;
  localparam int unsigned PP_QUEUE_DEPTH = 2;
  localparam int unsigned EXTENT_UNITS = 6;
  localparam int unsigned EXT_BASE_W = AXI_ADDR_W;
  localparam int unsigned EXT_LEN_W = SPAD_ADDR_W + 1;
  localparam int unsigned EXT_X_W = 17;
  localparam int unsigned EXT_Y_W = 32;
  localparam int unsigned EXT_PRODUCT_W = EXT_X_W + EXT_Y_W;
  localparam int unsigned EXT_END_W = EXT_PRODUCT_W + 2;

  // scoreboard ranges, one region number per range of a command
  localparam int unsigned RANGES = EXTENT_UNITS + 1;
  localparam int unsigned RANGE_STAGING = EXTENT_UNITS;
  localparam int unsigned REGION_W = $clog2(RANGES);
  localparam int unsigned SB_RELEASES = 3;

  // release ports, the command processor's ports first, then those of the sequencer and the DMA
  localparam int unsigned SB_RELEASE_PORTS = SB_RELEASES + SEQ_RELEASES + DMA_RELEASES;

  // six ranges is the most a matmul or a post-process registers, and four such commands fit
  localparam int unsigned SB_ENTRIES = 26;
  localparam int unsigned SB_RESERVED = 2;

  // how the dispatcher handles a decoded command
  typedef enum logic [2:0] {
    KIND_DMA = 3'd0,
    KIND_MM = 3'd1,
    KIND_WAIT = 3'd2,
    KIND_SIGNAL = 3'd3,
    KIND_FENCE = 3'd4,
    KIND_INTERRUPT = 3'd5,
    KIND_FAIL = 3'd6,
    KIND_PP = 3'd7
  } jm_cmd_kind_e;

  // command as fetched, with the fetch response folded in
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CMD_BITS-1:0] data;
    jm_cause_e cause;
    logic [AXI_ADDR_W-1:0] addr;
  } jm_cmd_raw_t;

  // scratchpad byte range [base, range_end)
  typedef struct packed {
    logic used;
    logic write;
    logic [SPAD_ADDR_W-1:0] base;
    logic [SPAD_ADDR_W:0] range_end;
  } jm_range_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    jm_cmd_kind_e kind;
    jm_range_t [RANGES-1:0] ranges;
    jm_cause_e cause;
    logic [AXI_ADDR_W-1:0] err_addr;
    jm_dma_desc_t dma;
    jm_mm_desc_t mm;
    jm_pp_desc_t pp;
    logic [SEM_IDX_W-1:0] sem;
    logic [31:0] value;
    logic mem_write;
    logic [AXI_ADDR_W-1:0] mem_addr;
    logic [2:0] vector;
  } jm_cmd_dec_t;

  // one extent check, base + len + x1 * y1 + x2 * y2
  typedef struct packed {
    logic used;
    logic in_memory;
    logic [EXT_BASE_W-1:0] base;
    logic [EXT_LEN_W-1:0] len;
    logic [EXT_X_W-1:0] x1;
    logic [EXT_Y_W-1:0] y1;
    logic [EXT_X_W-1:0] x2;
    logic [EXT_Y_W-1:0] y2;
  } jm_extent_t;

  // decode stage 1, the field checks and the extent terms of every unit
  typedef struct packed {
    jm_cmd_raw_t raw;
    jm_cmd_kind_e kind;
    logic opcode_bad;
    logic field_bad;
    logic check_stride;
    jm_extent_t [EXTENT_UNITS-1:0] unit;
  } jm_dec_fields_t;

  // command fields carried past the extent sums
  typedef struct packed {
    jm_cmd_raw_t raw;
    jm_cmd_kind_e kind;
    logic opcode_bad;
    logic field_bad;
  } jm_dec_carry_t;

  typedef struct packed {
    logic used;
    logic in_memory;
    logic [EXT_END_W-1:0] extent_end;
  } jm_extent_end_t;

  // record or signal write
  typedef struct packed {
    logic signal;
    jm_record_t record;
    logic [AXI_ADDR_W-1:0] mem_addr;
    logic [31:0] value;
  } jm_cmd_wr_req_t;

  typedef enum logic [1:0] {
    CMD_RUN = 2'd0,
    CMD_DRAIN = 2'd1,
    CMD_SWEEP = 2'd2,
    CMD_FINISH = 2'd3
  } jm_cmd_state_e;

  // ring control state seen by issue and retirement
  typedef struct packed {
    jm_cmd_state_e state;
    logic abort_req;
    logic aborting;
    logic stop;
    logic [CMD_ID_W-1:0] stop_id;
    logic rec_stop;
    logic eng_abort;
    logic [SLOT_W-1:0] head;
    logic [SLOT_W-1:0] sweep_end;
  } jm_cmd_ctl_t;

  // retirement queue entry
  typedef struct packed {
    logic pending;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    jm_status_e status;
    jm_cause_e cause;
    logic [AXI_ADDR_W-1:0] addr;
  } jm_retire_t;

endpackage
