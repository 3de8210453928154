package jm_seq_pkg;
  import jm_pkg::*;

  localparam int unsigned DIM_W = 17;
  localparam int unsigned LOG_W = 5;
  localparam int unsigned COUNT_W = 24;

  // jobs told apart by their retirement queue entry
  localparam int unsigned JOBS = 1 << CMD_ID_W;

  // the two C buffers are one ring of C_UNITS units of T / 16 rows each
  localparam int unsigned C_UNITS = 32;
  localparam int unsigned C_UNITS_LOG2 = $clog2(C_UNITS);
  localparam int unsigned C_UNIT_W = C_UNITS_LOG2 + 1;

  // group size that stands for the whole of K when neither A nor B is staged
  localparam logic [LOG_W-1:0] GROUP_LOG2_WHOLE = LOG_W'(DIM_W);

  typedef logic [SPAD_ADDR_W-1:0] spad_addr_t;
  typedef logic [AXI_ADDR_W-1:0] mem_addr_t;
  typedef logic [DIM_W-1:0] dim_t;
  typedef logic [LOG_W-1:0] log_t;
  typedef logic [C_UNIT_W-1:0] c_unit_t;

  // tile and buffer shape of one command
  typedef struct packed {
    log_t k_log2;
    log_t n_log2;
    log_t tile_log2;
    log_t group_log2;
    log_t c_log2;
    log_t sub_log2;
    log_t floor_log2;
    logic halving;
    logic resident;
    logic b_panel;
    log_t panel_log2;
    logic [2:0] block_step;
    logic [16:0] scale_stride;
    spad_addr_t [1:0] a_slot;
    spad_addr_t [1:0] b_slot;
    spad_addr_t [1:0] c_slot;
    spad_addr_t a_slot_stride;
    spad_addr_t b_slot_stride;
    spad_addr_t c_slot_stride;
    log_t c_unit_shift;
  } jm_seq_plan_t;

  // one K group of one tile, from the group walk to the pass walk
  typedef struct packed {
    logic staged;
    logic [1:0] a_release;
    logic b_release;
    logic tile_first;
    logic tile_last;
    logic cmd_last;
    spad_addr_t a_addr;
    logic [23:0] a_stride;
    spad_addr_t b_addr;
    logic [23:0] b_stride;
    spad_addr_t a_scale_addr;
    spad_addr_t b_scale_addr;
    spad_addr_t c_addr;
    mem_addr_t c_mem_addr;
    logic [9:0] rows;
    c_unit_t c_units;
    dim_t n_valid;
    dim_t n0;
    dim_t k_left;
    dim_t k_len;
  } jm_seq_group_t;

  // C tile in its staging buffer, stored in row groups
  typedef struct packed {
    jm_job_t job;
    logic cmd_last;
    spad_addr_t spad_addr;
    spad_addr_t spad_stride;
    mem_addr_t mem_addr;
    logic [23:0] mem_stride;
    logic [SPAD_ADDR_W:0] row_bytes;
    logic [9:0] rows;
    c_unit_t c_units;
  } jm_seq_store_t;

  // drained tile with its C store
  typedef struct packed {
    jm_job_t job;
    logic cmd_last;
    logic c_mem;
    jm_seq_store_t store;
  } jm_seq_track_t;

  // tile waiting for its post-processor done
  typedef struct packed {
    jm_job_t job;
    logic cmd_last;
    logic c_mem;
  } jm_seq_tile_t;

  // kind of each descriptor in the sequencer's DMA queue
  typedef struct packed {
    logic store;
    logic group_last;
    logic tile_last;
    logic cmd_last;
    c_unit_t c_units;
  } jm_seq_request_t;

endpackage
