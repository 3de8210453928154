package jm_pkg;

  // build selection
  typedef enum logic {
    JM_BUILD_LARGE = 1'b0,
    JM_BUILD_SMALL = 1'b1
  } jm_build_e;

  function automatic int unsigned jm_array_dim(jm_build_e build);
    return (build == JM_BUILD_LARGE) ? 64 : 16;
  endfunction

  function automatic int unsigned jm_lanes(jm_build_e build);
    return (build == JM_BUILD_LARGE) ? 16 : 4;
  endfunction

  function automatic int unsigned jm_spad_bytes(jm_build_e build);
    return (build == JM_BUILD_LARGE) ? (1 << 20) : (1 << 18);
  endfunction

  function automatic int unsigned jm_spad_line_bytes(jm_build_e build);
    return (build == JM_BUILD_LARGE) ? 64 : 32;
  endfunction

  function automatic int unsigned jm_spad_banks(jm_build_e build);
    return (build == JM_BUILD_LARGE) ? 16 : 8;
  endfunction

  function automatic int unsigned jm_axi_data_bits(jm_build_e build);
    return (build == JM_BUILD_LARGE) ? 512 : 128;
  endfunction

  // constants shared by both builds
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_READS = 64;
  localparam int unsigned AXI_MAX_WRITES = 32;
  localparam int unsigned AXI_BURST_MAX_BYTES = 1024;
  localparam int unsigned AXI_BOUNDARY_BYTES = 4096;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  localparam int unsigned CMD_BYTES = 64;
  localparam int unsigned CMD_BITS = CMD_BYTES * 8;
  localparam int unsigned RECORD_BYTES = 8;
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned SEM_COUNT = 16;
  localparam int unsigned SEM_IDX_W = 4;
  localparam int unsigned RING_LOG2_MIN = 1;
  localparam int unsigned RING_LOG2_MAX = 16;

  localparam int unsigned ACC_HALVES = 2;
  localparam int unsigned ACC_HALF_ROWS = 512;
  localparam int unsigned ACC_ROW_W = 9;
  localparam int unsigned L_ACC = 24;
  localparam int unsigned SPAD_RD_LAT = 4;
  localparam int unsigned FP32_MUL_LAT = 5;
  // cycles from the array middle to the accumulator port
  localparam int unsigned COLRED_LAT = 7;
  localparam int unsigned SFU_LATENCY = 91;
  localparam int unsigned SPAD_ADDR_W = 20;
  localparam int unsigned SPAD_REQUESTERS = 7;
  localparam int unsigned SPAD_WAIT_BOUND = 8;
  localparam int unsigned BLOCK_K = 32;
  localparam int unsigned LANE_W = 70;
  localparam int unsigned FP4_LANE_W = 14;
  localparam int unsigned BLOCKS_MAX = 4;

  // AXI IDs, requester in the upper two bits
  localparam logic [AXI_ID_W-1:0] AXI_ID_FETCH = 4'h0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_DMA_READ = 4'h4;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RECORD = 4'h8;
  localparam logic [AXI_ID_W-1:0] AXI_ID_DMA_WRITE = 4'hC;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // register map
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG0 = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG1 = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HEAD = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_BASE_LO = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_BASE_HI = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_RETIRED = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_CAUSE = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_INDEX = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_INT_STATUS = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_INT_ENABLE = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_CYCLES_LO = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_CYCLES_HI = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACTIVE_LO = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACTIVE_HI = 12'h06C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SEM_BASE = 12'h080;

  localparam logic [31:0] JM_ID_VALUE = 32'h4A4D_5855;
  localparam logic [31:0] JM_VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_ABORT_BIT = 1;
  localparam int unsigned CTRL_CLEAR_ERROR_BIT = 2;

  localparam int unsigned INT_CMD_BITS = 8;
  localparam int unsigned INT_ERROR_BIT = 8;
  localparam int unsigned INT_ABORT_BIT = 9;
  localparam int unsigned INT_W = 10;

  // command opcodes
  typedef enum logic [7:0] {
    OP_LOAD = 8'd1,
    OP_STORE = 8'd2,
    OP_MATMUL = 8'd3,
    OP_POSTPROC = 8'd4,
    OP_SEM_WAIT = 8'd5,
    OP_SEM_SIGNAL = 8'd6,
    OP_FENCE = 8'd7,
    OP_INTERRUPT = 8'd8
  } jm_opcode_e;

  // operand formats
  typedef enum logic [3:0] {
    FMT_INT8  = 4'd0,
    FMT_UINT8 = 4'd1,
    FMT_E4M3  = 4'd2,
    FMT_E5M2  = 4'd3,
    FMT_E2M1  = 4'd4
  } jm_in_fmt_e;

  // output formats
  typedef enum logic [3:0] {
    OUT_INT32 = 4'd0,
    OUT_FP32  = 4'd1,
    OUT_BF16  = 4'd2,
    OUT_E4M3  = 4'd3,
    OUT_E5M2  = 4'd4,
    OUT_INT8  = 4'd5
  } jm_out_fmt_e;

  // post-process input formats
  typedef enum logic [3:0] {
    PP_IN_INT32  = 4'd0,
    PP_IN_UINT32 = 4'd1,
    PP_IN_FP32   = 4'd2,
    PP_IN_BF16   = 4'd3
  } jm_pp_in_fmt_e;

  // special functions
  typedef enum logic [3:0] {
    SFU_NONE = 4'd0,
    SFU_EXP = 4'd1,
    SFU_TANH = 4'd2,
    SFU_SIGMOID = 4'd3,
    SFU_GELU = 4'd4,
    SFU_SILU = 4'd5,
    SFU_RECIP = 4'd6,
    SFU_RSQRT = 4'd7
  } jm_sfu_fn_e;

  // error causes
  typedef enum logic [7:0] {
    CAUSE_NONE = 8'd0,
    CAUSE_OPCODE = 8'd1,
    CAUSE_FIELD = 8'd2,
    CAUSE_RANGE = 8'd3,
    CAUSE_READ_SLVERR = 8'd4,
    CAUSE_READ_DECERR = 8'd5,
    CAUSE_WRITE_SLVERR = 8'd6,
    CAUSE_WRITE_DECERR = 8'd7,
    CAUSE_FETCH_SLVERR = 8'd8,
    CAUSE_FETCH_DECERR = 8'd9,
    CAUSE_RECORD_SLVERR = 8'd10,
    CAUSE_RECORD_DECERR = 8'd11
  } jm_cause_e;

  // completion status
  typedef enum logic [7:0] {
    STAT_DONE = 8'd0,
    STAT_FAILED = 8'd1,
    STAT_CANCELLED = 8'd2,
    STAT_ABORTED = 8'd3
  } jm_status_e;

  // command layouts, byte 0 in bits [7:0]
  typedef struct packed {
    logic [23:0][7:0] reserved;
    logic [31:0] spad_stride2;
    logic [31:0] spad_stride1;
    logic [31:0] mem_stride2;
    logic [31:0] mem_stride1;
    logic [15:0] count2;
    logic [15:0] count1;
    logic [31:0] spad_addr;
    logic [63:0] mem_addr;
    logic [31:0] row_bytes;
    logic [TAG_W-1:0] tag;
    logic [7:0] flags;
    logic [7:0] opcode;
  } jm_cmd_dma_t;

  typedef struct packed {
    logic reserved;
    logic bias;
    logic chan_scale;
    logic ovf_nan;
    jm_out_fmt_e out_fmt;
  } jm_mm_out_t;

  typedef struct packed {
    logic [9:0] staging_kib;
    logic [13:0] staging_base64;
    logic [23:0] vec_addr;
    logic [23:0] b_scale_addr;
    logic [23:0] a_scale_addr;
    logic [23:0] c_batch_stride64;
    logic [23:0] b_batch_stride64;
    logic [23:0] a_batch_stride64;
    logic [23:0] c_stride;
    logic [23:0] b_stride;
    logic [23:0] a_stride;
    logic [47:0] c_addr;
    logic [47:0] b_addr;
    logic [47:0] a_addr;
    logic [15:0] batch_minus1;
    logic [15:0] k_minus1;
    logic [15:0] n_minus1;
    logic [15:0] m_minus1;
    logic [7:0] reserved7;
    logic [3:0] reserved6;
    jm_sfu_fn_e sfu_fn;
    jm_mm_out_t out;
    jm_in_fmt_e b_fmt;
    jm_in_fmt_e a_fmt;
    logic [TAG_W-1:0] tag;
    logic reserved_flag;
    logic b_scaled;
    logic a_scaled;
    logic b_trans;
    logic a_trans;
    logic c_mem;
    logic b_mem;
    logic a_mem;
    logic [7:0] opcode;
  } jm_cmd_mm_t;

  typedef struct packed {
    logic [23:0][7:0] reserved;
    logic [31:0] vec_addr;
    logic [31:0] red_addr;
    logic [31:0] row_value_addr;
    logic [31:0] dst_stride;
    logic [31:0] src_stride;
    logic [31:0] dst_addr;
    logic [31:0] src_addr;
    logic [15:0] cols_minus1;
    logic [15:0] rows_minus1;
    logic [15:0] reserved6;
    logic [2:0] reserved5;
    logic ovf_nan;
    jm_sfu_fn_e sfu_fn;
    jm_out_fmt_e out_fmt;
    jm_pp_in_fmt_e in_fmt;
    logic [TAG_W-1:0] tag;
    logic [1:0] reserved_flags;
    logic bias;
    logic chan_scale;
    logic normalize;
    logic sub_exp;
    logic row_sum;
    logic row_max;
    logic [7:0] opcode;
  } jm_cmd_pp_t;

  typedef struct packed {
    logic [39:0][7:0] reserved;
    logic [63:0] mem_addr;
    logic [3:0][7:0] reserved12;
    logic [31:0] value;
    logic [2:0][7:0] reserved5;
    logic [3:0] reserved4;
    logic [SEM_IDX_W-1:0] sem;
    logic [TAG_W-1:0] tag;
    logic [6:0] reserved_flags;
    logic mem_write;
    logic [7:0] opcode;
  } jm_cmd_sem_t;

  typedef struct packed {
    logic [58:0][7:0] reserved;
    logic [4:0] reserved4;
    logic [2:0] vector;
    logic [TAG_W-1:0] tag;
    logic [7:0] flags;
    logic [7:0] opcode;
  } jm_cmd_misc_t;

  typedef struct packed {
    logic [15:0] reserved;
    jm_cause_e cause;
    jm_status_e status;
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
  } jm_record_t;

  // internal AXI channels, ID and fixed fields added by jm_axi_mst
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0] size;
  } jm_axi_addr_t;

  typedef struct packed {logic [1:0] resp;} jm_axi_b_t;

  // registers to command processor
  typedef struct packed {
    logic enable;
    logic abort;
    logic clear_error;
    logic issue_hold;
    logic [AXI_ADDR_W-1:0] ring_base;
    logic [4:0] ring_log2;
    logic [AXI_ADDR_W-1:0] cq_base;
    logic tail_we;
    logic [SLOT_W-1:0] tail;
    logic head_we;
    logic [SLOT_W-1:0] head;
    logic sem_we;
    logic [SEM_IDX_W-1:0] sem_idx;
    logic [31:0] sem_wdata;
  } jm_regs_cmd_t;

  // command processor to registers
  typedef struct packed {
    logic busy;
    logic halted;
    logic aborting;
    logic signal_queued;
    logic [SLOT_W-1:0] head;
    logic [31:0] retired;
    jm_cause_e err_cause;
    logic [SLOT_W-1:0] err_index;
    logic [AXI_ADDR_W-1:0] err_addr;
    logic [INT_W-1:0] int_set;
    logic [SEM_COUNT-1:0][31:0] sem;
  } jm_cmd_regs_t;

  // engine identity of a dispatched command, id is its retirement queue entry
  localparam int unsigned CMD_ID_W = 3;

  typedef struct packed {
    logic [CMD_ID_W-1:0] id;
    logic [SLOT_W-1:0]   slot;
  } jm_job_t;

  // scoreboard regions that a unit releases before its command completes
  localparam int unsigned SB_REGION_W = 3;
  localparam int unsigned SEQ_RELEASES = 2;
  localparam int unsigned DMA_RELEASES = 2;
  localparam logic [SB_REGION_W-1:0] REGION_DMA_SPAD = 3'd1;
  localparam logic [SB_REGION_W-1:0] REGION_MM_A = 3'd0;
  localparam logic [SB_REGION_W-1:0] REGION_MM_B = 3'd1;
  localparam logic [SB_REGION_W-1:0] REGION_MM_A_SCALE = 3'd3;
  localparam logic [SB_REGION_W-1:0] REGION_MM_B_SCALE = 3'd4;

  typedef struct packed {
    logic valid;
    logic [CMD_ID_W-1:0] id;
    logic [SB_REGION_W-1:0] region;
  } jm_release_t;

  // DMA descriptor, byte addressed
  typedef struct packed {
    jm_job_t job;
    logic store;
    logic [AXI_ADDR_W-1:0] mem_addr;
    logic [SPAD_ADDR_W-1:0] spad_addr;
    logic [SPAD_ADDR_W:0] row_bytes;
    logic [15:0] count1;
    logic [15:0] count2;
    logic [31:0] mem_stride1;
    logic [31:0] mem_stride2;
    logic [SPAD_ADDR_W-1:0] spad_stride1;
    logic [SPAD_ADDR_W-1:0] spad_stride2;
  } jm_dma_desc_t;

  // completion of a job by an engine
  typedef struct packed {
    jm_job_t job;
    logic error;
    jm_cause_e cause;
    logic [AXI_ADDR_W-1:0] addr;
  } jm_done_t;

  // decoded matmul for the sequencer
  typedef struct packed {
    jm_job_t job;
    jm_in_fmt_e a_fmt;
    jm_in_fmt_e b_fmt;
    jm_mm_out_t out;
    jm_sfu_fn_e sfu_fn;
    logic a_trans;
    logic b_trans;
    logic a_scaled;
    logic b_scaled;
    logic a_mem;
    logic b_mem;
    logic c_mem;
    logic [16:0] m;
    logic [16:0] n;
    logic [16:0] k;
    logic [16:0] batch;
    logic [AXI_ADDR_W-1:0] a_addr;
    logic [AXI_ADDR_W-1:0] b_addr;
    logic [AXI_ADDR_W-1:0] c_addr;
    logic [23:0] a_stride;
    logic [23:0] b_stride;
    logic [23:0] c_stride;
    logic [29:0] a_batch_stride;
    logic [29:0] b_batch_stride;
    logic [29:0] c_batch_stride;
    logic [SPAD_ADDR_W-1:0] a_scale_addr;
    logic [SPAD_ADDR_W-1:0] b_scale_addr;
    logic [SPAD_ADDR_W-1:0] vec_addr;
    logic [SPAD_ADDR_W-1:0] staging_base;
    logic [SPAD_ADDR_W:0] staging_bytes;
  } jm_mm_desc_t;

  // pass tag carried by every activation row
  typedef struct packed {
    jm_in_fmt_e a_fmt;
    jm_in_fmt_e b_fmt;
    logic half;
    logic [ACC_ROW_W-1:0] row;
    logic first;
    logic last;
  } jm_tag_t;

  // one pass of one tile, sequencer to feeder
  typedef struct packed {
    jm_in_fmt_e a_fmt;
    jm_in_fmt_e b_fmt;
    logic a_trans;
    logic b_trans;
    logic a_scaled;
    logic b_scaled;
    logic [SPAD_ADDR_W-1:0] a_addr;
    logic [23:0] a_stride;
    logic [SPAD_ADDR_W-1:0] b_addr;
    logic [23:0] b_stride;
    logic [SPAD_ADDR_W-1:0] a_scale_addr;
    logic [SPAD_ADDR_W-1:0] b_scale_addr;
    logic [16:0] scale_stride;
    logic [9:0] rows;
    logic [16:0] k_valid;
    logic [16:0] n_valid;
    logic half;
    logic first;
    logic last;
  } jm_pass_t;

  // drain of one accumulator tile, sequencer to accumulator and post-processor
  // The tile starts at column n0 of a matmul with N = n. cmd_first marks a command's first tile.
  typedef struct packed {
    logic cmd_first;
    logic half;
    logic [9:0] rows;
    logic [16:0] n_valid;
    jm_mm_out_t out;
    jm_sfu_fn_e sfu_fn;
    logic [SPAD_ADDR_W-1:0] c_addr;
    logic [23:0] c_stride;
    logic [SPAD_ADDR_W-1:0] vec_addr;
    logic [16:0] n;
    logic [16:0] n0;
  } jm_drain_t;

  // decoded post-process for the post-processor
  typedef struct packed {
    jm_job_t job;
    logic row_max;
    logic row_sum;
    logic sub_exp;
    logic normalize;
    logic chan_scale;
    logic bias;
    jm_pp_in_fmt_e in_fmt;
    jm_out_fmt_e out_fmt;
    jm_sfu_fn_e sfu_fn;
    logic ovf_nan;
    logic [16:0] rows;
    logic [16:0] cols;
    logic [SPAD_ADDR_W-1:0] src_addr;
    logic [SPAD_ADDR_W-1:0] dst_addr;
    logic [SPAD_ADDR_W-1:0] src_stride;
    logic [SPAD_ADDR_W-1:0] dst_stride;
    logic [SPAD_ADDR_W-1:0] row_value_addr;
    logic [SPAD_ADDR_W-1:0] red_addr;
    logic [SPAD_ADDR_W-1:0] vec_addr;
  } jm_pp_desc_t;

  // partial-sum lane with special-value flags
  typedef struct packed {
    logic nan;
    logic pinf;
    logic ninf;
    logic [LANE_W-1:0] value;
  } jm_lane_t;

  // accumulator sign and kind travel with the sum
  typedef enum logic [1:0] {
    ACC_FP32   = 2'd0,
    ACC_INT32  = 2'd1,
    ACC_UINT32 = 2'd2
  } jm_acc_kind_e;

  // block sums of one column for one array row, K ascending from index 0
  typedef struct packed {
    logic [BLOCKS_MAX-1:0][31:0] sum;
    logic [2:0] count;
  } jm_blocks_t;

  // scratchpad requester index
  typedef enum logic [2:0] {
    SPAD_DMA_WR = 3'd0,
    SPAD_DMA_RD = 3'd1,
    SPAD_FEED_ACT = 3'd2,
    SPAD_FEED_WT = 3'd3,
    SPAD_FEED_SCALE = 3'd4,
    SPAD_PP_RD = 3'd5,
    SPAD_PP_WR = 3'd6
  } jm_spad_port_e;

  // build-dependent sizes and payload types
  virtual class jm_cfg #(
      jm_build_e BUILD = JM_BUILD_LARGE
  );
    localparam int unsigned ROWS = jm_array_dim(BUILD);
    localparam int unsigned COLS = jm_array_dim(BUILD);
    localparam int unsigned LANES = jm_lanes(BUILD);
    localparam int unsigned SPAD_BYTES = jm_spad_bytes(BUILD);
    localparam int unsigned SPAD_AW = $clog2(SPAD_BYTES);
    localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
    localparam int unsigned LINE_BITS = LINE_BYTES * 8;
    localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
    localparam int unsigned LINE_ADDR_W = SPAD_AW - LINE_OFS_W;
    localparam int unsigned BANKS = jm_spad_banks(BUILD);
    localparam int unsigned BANK_W = $clog2(BANKS);
    localparam int unsigned BANK_LINES = SPAD_BYTES / (LINE_BYTES * BANKS);
    localparam int unsigned HASH_FIELDS = (LINE_ADDR_W + BANK_W - 1) / BANK_W;
    localparam int unsigned AXI_DATA_W = jm_axi_data_bits(BUILD);
    localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
    localparam int unsigned AXI_SIZE = $clog2(AXI_STRB_W);
    localparam int unsigned BEATS_PER_CMD = CMD_BYTES / AXI_STRB_W;
    localparam int unsigned ACC_COLS = COLS;
    localparam int unsigned K_PASS_INT8 = ROWS;
    localparam int unsigned ROW_IDX_W = $clog2(ROWS);
    localparam int unsigned COL_IDX_W = $clog2(COLS);
    localparam int unsigned ARRAY_LAT = ROWS / 2 + 1;

    // scratchpad bank of a line, xor of the BANK_W-bit fields of the line address
    static function automatic logic [BANK_W-1:0] spad_bank_of(input logic [LINE_ADDR_W-1:0] line);
      logic [HASH_FIELDS*BANK_W-1:0] padded;
      logic [BANK_W-1:0] hash;
      padded = (HASH_FIELDS * BANK_W)'(line);
      hash   = '0;
      for (int field = 0; field < HASH_FIELDS; field++) begin
        hash ^= padded[field*BANK_W+:BANK_W];
      end
      return hash;
    endfunction

    // scratchpad line request, line address and byte mask
    typedef struct packed {
      logic write;
      logic [LINE_ADDR_W-1:0] line;
      logic [LINE_BYTES-1:0] mask;
      logic [LINE_BITS-1:0] data;
    } spad_req_t;

    typedef struct packed {logic [LINE_BITS-1:0] data;} spad_rsp_t;

    // AXI data beats
    typedef struct packed {
      logic [AXI_DATA_W-1:0] data;
      logic [AXI_STRB_W-1:0] strb;
      logic last;
    } axi_w_t;

    typedef struct packed {
      logic [AXI_DATA_W-1:0] data;
      logic [1:0] resp;
      logic last;
    } axi_r_t;

    // row control at launch, before skew
    typedef struct packed {
      logic valid;
      logic bank;
      jm_tag_t tag;
      logic [BLOCKS_MAX-1:0][7:0] a_scale;
    } row_tag_t;

    // activation row at the feeder edge, before skew
    typedef struct packed {
      row_tag_t ctrl;
      logic [ROWS-1:0][7:0] data;
    } act_row_t;

    // element entering one array row after skew, split_data feeds the
    // right half of the columns when the small build runs FP8 as two halves
    typedef struct packed {
      logic valid;
      logic bank;
      jm_in_fmt_e a_fmt;
      jm_in_fmt_e b_fmt;
      logic [7:0] split_data;
      logic [7:0] data;
    } act_elem_t;

    // weight row write in launch-time order
    typedef struct packed {
      logic valid;
      logic bank;
      logic [ROW_IDX_W-1:0] row;
      jm_in_fmt_e b_fmt;
      logic [COLS-1:0][7:0] data;
    } wt_row_t;

    // block scales of B for one pass, loaded with the weights
    typedef struct packed {
      logic valid;
      logic bank;
      logic [COLS-1:0][BLOCKS_MAX-1:0][7:0] scale;
    } b_scale_t;

    // partial sums leaving the middle of one column
    typedef struct packed {
      logic valid;
      logic bank;
      jm_tag_t tag;
      logic [BLOCKS_MAX-1:0][7:0] a_scale;
      jm_lane_t upper;
      jm_lane_t lower;
    } psum_t;

    // accumulator update of one column
    typedef struct packed {
      logic valid;
      jm_tag_t tag;
      jm_acc_kind_e kind;
      jm_blocks_t blocks;
    } acc_upd_t;

    // drained accumulator row
    typedef struct packed {
      logic [ACC_ROW_W-1:0] row;
      logic last;
      jm_acc_kind_e kind;
      logic [COLS-1:0][31:0] data;
    } drain_row_t;

    // post-processor lanes
    typedef struct packed {
      logic [LANES-1:0][31:0] data;
      logic last;
    } pp_lanes_t;
  endclass

endpackage
