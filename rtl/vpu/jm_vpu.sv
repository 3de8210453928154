module jm_vpu
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input logic cmd_eng_abort,

    input  logic      seq_vpu_drain_valid,
    output logic      seq_vpu_drain_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the accumulator uses the half
    input  jm_drain_t seq_vpu_drain,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic vpu_seq_done_valid,
    output logic vpu_seq_row_done,
    output logic vpu_seq_idle,

    input  logic        cmd_vpu_pp_valid,
    output logic        cmd_vpu_pp_ready,
    input  jm_pp_desc_t cmd_vpu_pp,
    output logic        vpu_cmd_done_valid,
    output jm_done_t    vpu_cmd_done,

    input  logic                       acc_vpu_row_valid,
    output logic                       acc_vpu_row_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // rows arrive in order, so the row index and last flag are not needed
    input  jm_cfg#(BUILD)::drain_row_t acc_vpu_row,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      vpu_spad_rd_valid,
    input  logic                      spad_vpu_rd_ready,
    output jm_cfg#(BUILD)::spad_req_t vpu_spad_rd,
    input  logic                      spad_vpu_data_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_vpu_data,

    output logic                      vpu_spad_wr_valid,
    input  logic                      spad_vpu_wr_ready,
    output jm_cfg#(BUILD)::spad_req_t vpu_spad_wr
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned LANES = jm_lanes(BUILD);
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD)) - LINE_OFS_W;
  localparam int unsigned WORDS = LINE_BYTES / 4;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned ROW_BEATS = COLS / LANES;
  localparam int unsigned ROW_BEAT_W = $clog2(ROW_BEATS);
  localparam int unsigned LINE_SLOT_W = $clog2(LINE_BYTES / LANES);
  localparam int unsigned LANE_IN_LAT = 18;
  localparam int unsigned NORM_LAT = FP32_MUL_LAT;
  localparam int unsigned CVT_LAT = 4;
  localparam int unsigned BEAT_DEPTH = 128;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 4);
  localparam int unsigned SPAD_LAT = SPAD_RD_LAT;
  localparam int unsigned DRAIN_DEPTH = 2;
  // one chunk per beat reaches a partial every fourth beat, inside the adder latency
  localparam bit CHUNK_GAP = (16 / LANES) * 4 < 5;
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;

  typedef struct packed {
    jm_out_fmt_e out_fmt;
    logic ovf_nan;
    jm_sfu_fn_e sfu_fn;
    logic chan_scale;
    logic bias;
    logic [9:0] rows;
    logic [16:0] cols;
    logic [SPAD_ADDR_W-1:0] c_addr;
    logic [SPAD_ADDR_W-1:0] c_stride;
  } drain_ctrl_t;

  typedef struct packed {
    logic scale;
    logic bias;
    logic [LINE_ADDR_W-1:0] scale_line;
    logic [LINE_ADDR_W-1:0] bias_line;
  } vec_req_t;

  // one beat of L columns, everything the pipeline needs besides the lane values
  typedef struct packed {
    logic valid;
    logic data;
    logic recip;
    logic reduce;
    logic max;
    logic row_last;
    logic last;
    logic pp;
    logic raw;
    logic normalize;
    jm_out_fmt_e out_fmt;
    logic ovf_nan;
    jm_sfu_fn_e sfu_fn;
    logic [1:0] size_log;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_SLOT_W-1:0] slot;
    logic flush;
    logic [LANES-1:0] lane_valid;
  } ctrl_t;


  logic abort;

  // drain queue, addresses in bytes
  drain_ctrl_t drain_in;
  drain_ctrl_t drain_head;
  logic drain_head_valid;
  logic drain_pop;
  logic drain_in_ready;
  vec_req_t vec_in;
  vec_req_t vec_head;
  logic vec_in_ready;
  logic vec_head_valid;
  logic vec_pop;
  logic [SPAD_ADDR_W-1:0] bias_base;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DRAIN_DEPTH+1)-1:0] drain_count;
  logic [$clog2(DRAIN_DEPTH+1)-1:0] vec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SPAD_ADDR_W-1:0] line_up(logic [SPAD_ADDR_W-1:0] addr);
    return (addr + SPAD_ADDR_W'(LINE_BYTES - 1)) & ~SPAD_ADDR_W'(LINE_BYTES - 1);
  endfunction

  function automatic logic [1:0] size_log_of(jm_out_fmt_e fmt);
    case (fmt)
      OUT_INT32, OUT_FP32: return 2'd2;
      OUT_BF16: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  assign abort = cmd_eng_abort;

  assign drain_in.out_fmt = seq_vpu_drain.out.out_fmt;
  assign drain_in.ovf_nan = seq_vpu_drain.out.ovf_nan;
  assign drain_in.sfu_fn = seq_vpu_drain.sfu_fn;
  assign drain_in.chan_scale = seq_vpu_drain.out.chan_scale;
  assign drain_in.bias = seq_vpu_drain.out.bias;
  assign drain_in.rows = seq_vpu_drain.rows;
  assign drain_in.cols = (seq_vpu_drain.n_valid > 17'(COLS)) ? 17'(COLS) : seq_vpu_drain.n_valid;
  assign drain_in.c_addr = seq_vpu_drain.c_addr;
  assign drain_in.c_stride = seq_vpu_drain.c_stride[SPAD_ADDR_W-1:0];

  // the bias vector starts at the line after the scale vector
  assign bias_base = seq_vpu_drain.out.chan_scale ? line_up(
      seq_vpu_drain.vec_addr + SPAD_ADDR_W'({seq_vpu_drain.n, 2'b00})
  ) : seq_vpu_drain.vec_addr;
  assign vec_in.scale = seq_vpu_drain.out.chan_scale;
  assign vec_in.bias = seq_vpu_drain.out.bias;
  assign vec_in.scale_line = LINE_ADDR_W'((seq_vpu_drain.vec_addr +
      SPAD_ADDR_W'({seq_vpu_drain.n0, 2'b00})) >> LINE_OFS_W);
  assign vec_in.bias_line = LINE_ADDR_W'((bias_base + SPAD_ADDR_W'({seq_vpu_drain.n0, 2'b00})) >>
      LINE_OFS_W);

  jm_fifo #(
      .T    (drain_ctrl_t),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (seq_vpu_drain_valid && vec_in_ready),
      .in_ready (drain_in_ready),
      .in_data  (drain_in),
      .out_valid(drain_head_valid),
      .out_ready(drain_pop),
      .out_data (drain_head),
      .count    (drain_count)
  );

  jm_fifo #(
      .T    (vec_req_t),
      .DEPTH(DRAIN_DEPTH)
  ) u_vec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (seq_vpu_drain_valid && drain_in_ready),
      .in_ready (vec_in_ready),
      .in_data  (vec_in),
      .out_valid(vec_head_valid),
      .out_ready(vec_pop),
      .out_data (vec_head),
      .count    (vec_count)
  );

  // drops new drains while aborting
  assign seq_vpu_drain_ready = (drain_in_ready && vec_in_ready) || abort;

  // vectors of each drain, read ahead of its rows
  logic buf_valid;
  logic buf_ready;
  logic buf_index;
  logic release_valid;
  logic vec_rd_valid;
  logic vec_rd_ready;
  logic [LINE_ADDR_W-1:0] vec_rd_line;
  logic vec_rsp_valid;
  logic [LANES-1:0][31:0] lookup_scale;
  logic [LANES-1:0][31:0] lookup_bias;
  logic vec_busy;
  logic idle;

  logic job_active_q;
  logic job_pp_q;
  logic job_buf_q;
  logic [ROW_BEAT_W-1:0] drain_beat;

  jm_vpu_vec #(
      .COLS       (COLS),
      .LANES      (LANES),
      .LINE_BYTES (LINE_BYTES),
      .LINE_ADDR_W(LINE_ADDR_W)
  ) u_vec (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (abort),
      .idle          (idle),
      .req_valid     (vec_head_valid),
      .req_ready     (vec_pop),
      .req_scale     (vec_head.scale),
      .req_bias      (vec_head.bias),
      .req_scale_line(vec_head.scale_line),
      .req_bias_line (vec_head.bias_line),
      .buf_valid     (buf_valid),
      .buf_ready     (buf_ready),
      .buf_index     (buf_index),
      .release_valid (release_valid),
      .release_index (job_buf_q),
      .rd_valid      (vec_rd_valid),
      .rd_ready      (vec_rd_ready),
      .rd_line       (vec_rd_line),
      .rsp_valid     (vec_rsp_valid),
      .rsp_data      (spad_vpu_data.data),
      .lookup_index  (job_buf_q),
      .lookup_beat   (drain_beat),
      .lookup_scale  (lookup_scale),
      .lookup_bias   (lookup_bias),
      .busy          (vec_busy)
  );

  // post-process command, one at a time until its last write
  /* verilator lint_off UNUSEDSIGNAL */
  // the source reader and the job take the addresses and sizes at the start
  jm_pp_desc_t pp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pp_busy_q;
  logic pp_start;
  logic pp_reduce;
  logic src_rd_valid;
  logic src_rd_ready;
  logic [LINE_ADDR_W-1:0] src_rd_line;
  logic src_rsp_valid;
  logic src_beat_valid;
  logic src_beat_ready;
  logic [LANES-1:0][31:0] src_values;
  logic [LANES-1:0][31:0] src_scale;
  logic [LANES-1:0][31:0] src_bias;
  logic [31:0] src_row_value;
  logic [LANES-1:0] src_lane_valid;
  logic src_row_first;
  logic src_row_last;
  logic src_last;
  logic src_busy;
  logic [SPAD_ADDR_W-1:0] pp_bias_addr;

  assign pp_reduce = pp_q.row_max || pp_q.row_sum;
  assign pp_start = !job_active_q && !drain_head_valid && cmd_vpu_pp_valid && !pp_busy_q && !abort;
  assign cmd_vpu_pp_ready = pp_start;
  assign pp_bias_addr = cmd_vpu_pp.chan_scale ? line_up(
      cmd_vpu_pp.vec_addr + SPAD_ADDR_W'({cmd_vpu_pp.cols, 2'b00})
  ) : cmd_vpu_pp.vec_addr;

  always_ff @(posedge clk) begin
    if (pp_start) begin
      pp_q <= cmd_vpu_pp;
    end
  end

  jm_vpu_src #(
      .LANES      (LANES),
      .LINE_BYTES (LINE_BYTES),
      .LINE_ADDR_W(LINE_ADDR_W)
  ) u_src (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (abort),
      .start               (pp_start),
      .start_rows          (cmd_vpu_pp.rows),
      .start_cols          (cmd_vpu_pp.cols),
      .start_bf16          (cmd_vpu_pp.in_fmt == PP_IN_BF16),
      .start_src_line      (LINE_ADDR_W'(cmd_vpu_pp.src_addr >> LINE_OFS_W)),
      .start_src_stride    (LINE_ADDR_W'(cmd_vpu_pp.src_stride >> LINE_OFS_W)),
      .start_scale         (cmd_vpu_pp.chan_scale),
      .start_scale_line    (LINE_ADDR_W'(cmd_vpu_pp.vec_addr >> LINE_OFS_W)),
      .start_bias          (cmd_vpu_pp.bias),
      .start_bias_line     (LINE_ADDR_W'(pp_bias_addr >> LINE_OFS_W)),
      .start_row_value     (cmd_vpu_pp.sub_exp || cmd_vpu_pp.normalize),
      .start_row_value_line(LINE_ADDR_W'(cmd_vpu_pp.row_value_addr >> LINE_OFS_W)),
      .start_row_value_word(cmd_vpu_pp.row_value_addr[2+:WORD_W]),
      .rd_valid            (src_rd_valid),
      .rd_ready            (src_rd_ready),
      .rd_line             (src_rd_line),
      .rsp_valid           (src_rsp_valid),
      .rsp_data            (spad_vpu_data.data),
      .beat_valid          (src_beat_valid),
      .beat_ready          (src_beat_ready),
      .beat_values         (src_values),
      .beat_scale          (src_scale),
      .beat_bias           (src_bias),
      .beat_row_value      (src_row_value),
      .beat_lane_valid     (src_lane_valid),
      .beat_row_first      (src_row_first),
      .beat_row_last       (src_row_last),
      .beat_last           (src_last),
      .busy                (src_busy)
  );

  // scratchpad reads, drain vectors first, responses return in order
  logic rd_hold_valid_q;
  logic rd_hold_vec_q;
  logic [LINE_ADDR_W-1:0] rd_hold_line_q;
  logic rd_free;
  logic rd_accept;
  logic [SPAD_LAT-1:0] rd_owner_q;
  logic [SPAD_LAT-1:0] rd_live_q;

  assign rd_free = !rd_hold_valid_q || spad_vpu_rd_ready;
  assign vec_rd_ready = rd_free;
  assign src_rd_ready = rd_free && !vec_rd_valid;
  assign rd_accept = rd_hold_valid_q && spad_vpu_rd_ready;

  // a request once shown is held until taken, also through an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hold_valid_q <= 1'b0;
      rd_hold_vec_q   <= 1'b0;
      rd_hold_line_q  <= '0;
    end else if (rd_free) begin
      rd_hold_valid_q <= vec_rd_valid || src_rd_valid;
      rd_hold_vec_q   <= vec_rd_valid;
      rd_hold_line_q  <= vec_rd_valid ? vec_rd_line : src_rd_line;
    end
  end

  assign vpu_spad_rd_valid = rd_hold_valid_q;
  assign vpu_spad_rd.write = 1'b0;
  assign vpu_spad_rd.line  = rd_hold_line_q;
  assign vpu_spad_rd.mask  = '0;
  assign vpu_spad_rd.data  = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owner_q <= '0;
      rd_live_q  <= '0;
    end else begin
      rd_owner_q <= {rd_owner_q[SPAD_LAT-2:0], rd_hold_vec_q};
      rd_live_q  <= {rd_live_q[SPAD_LAT-2:0], rd_accept && !abort};
      if (abort) begin
        rd_live_q <= '0;
      end
    end
  end

  // reads issued before an abort still return their data, which is dropped here
  assign vec_rsp_valid = spad_vpu_data_valid && rd_live_q[SPAD_LAT-1] && rd_owner_q[SPAD_LAT-1];
  assign src_rsp_valid = spad_vpu_data_valid && rd_live_q[SPAD_LAT-1] && !rd_owner_q[SPAD_LAT-1];

  // job and beat position
  /* verilator lint_off UNUSEDSIGNAL */
  // the start address goes to the row counters
  drain_ctrl_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [16:0] row_q;
  logic [16:0] beat_q;
  logic [16:0] beats_per_row;
  logic [16:0] job_rows;
  logic [SPAD_ADDR_W-1:0] row_addr_q;
  logic [SPAD_ADDR_W-1:0] beat_addr_q;
  logic recip_sent_q;
  logic gap_q;
  logic [BEAT_COUNT_W-1:0] inflight_q;
  logic [BEAT_COUNT_W-1:0] beat_fifo_count;
  logic drain_start;
  logic credit;
  logic recip_beat;
  logic source_valid;
  logic issue;
  logic data_issue;
  logic row_last_beat;
  logic job_last_beat;
  logic empty_job;
  logic beat_exit;
  logic [1:0] size_log;
  logic [LINE_SLOT_W-1:0] slot;
  logic slot_last;
  ctrl_t ctrl_issue;
  logic [LANES-1:0][31:0] lane_value;
  logic [LANES-1:0][31:0] lane_scale;
  logic [LANES-1:0][31:0] lane_bias;
  logic [31:0] lane_offset;
  jm_pp_in_fmt_e lane_fmt;

  assign drain_start = !job_active_q && drain_head_valid && buf_valid && !abort;
  assign buf_ready   = drain_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      job_pp_q <= 1'b0;
      job_buf_q <= 1'b0;
      job_q <= '0;
      pp_busy_q <= 1'b0;
    end else if (abort) begin
      job_active_q <= 1'b0;
      pp_busy_q <= 1'b0;
    end else begin
      if (drain_start) begin
        job_active_q <= 1'b1;
        job_pp_q <= 1'b0;
        job_buf_q <= buf_index;
        job_q <= drain_head;
      end else if (pp_start) begin
        job_active_q <= 1'b1;
        job_pp_q <= 1'b1;
        pp_busy_q <= 1'b1;
        job_q.out_fmt <= cmd_vpu_pp.out_fmt;
        job_q.ovf_nan <= cmd_vpu_pp.ovf_nan;
        job_q.sfu_fn <= cmd_vpu_pp.sfu_fn;
        job_q.chan_scale <= cmd_vpu_pp.chan_scale;
        job_q.bias <= cmd_vpu_pp.bias;
        job_q.rows <= '0;
        job_q.cols <= cmd_vpu_pp.cols;
        job_q.c_addr <= cmd_vpu_pp.dst_addr;
        job_q.c_stride <= cmd_vpu_pp.dst_stride;
      end else if (data_issue && job_last_beat) begin
        job_active_q <= 1'b0;
      end
      if (vpu_cmd_done_valid) begin
        pp_busy_q <= 1'b0;
      end
    end
  end

  assign job_rows = job_pp_q ? pp_q.rows : 17'(job_q.rows);
  assign beats_per_row = 17'((18'(job_q.cols) + 18'(LANES - 1)) >> LANE_SHIFT);
  assign empty_job = !job_pp_q && (job_q.rows == '0);
  assign row_last_beat = job_pp_q ? src_row_last : (beat_q + 17'd1 == beats_per_row);
  assign job_last_beat = empty_job || (job_pp_q ? src_last :
      (row_last_beat && (row_q + 17'd1 == job_rows)));
  assign drain_beat = ROW_BEAT_W'(beat_q);
  assign drain_pop = drain_start;
  assign release_valid = data_issue && !job_pp_q && job_last_beat;

  // a post-process row with normalize starts with the reciprocal of its row value
  assign recip_beat = job_pp_q && pp_q.normalize && src_row_first && !recip_sent_q;
  assign source_valid = job_pp_q ? src_beat_valid : (empty_job || acc_vpu_row_valid);
  assign credit = (32'(inflight_q) + 32'(beat_fifo_count) + 1 < BEAT_DEPTH);
  assign issue = job_active_q && source_valid && credit && !gap_q && !abort;
  assign data_issue = issue && !recip_beat;
  assign src_beat_ready = job_pp_q && data_issue;
  assign acc_vpu_row_ready = abort ||
      (job_active_q && !job_pp_q && !empty_job && data_issue && row_last_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      beat_q <= '0;
      row_addr_q <= '0;
      beat_addr_q <= '0;
      recip_sent_q <= 1'b0;
      gap_q <= 1'b0;
    end else if (abort) begin
      recip_sent_q <= 1'b0;
      gap_q <= 1'b0;
    end else if (drain_start) begin
      row_q <= '0;
      beat_q <= '0;
      row_addr_q <= drain_head.c_addr;
      beat_addr_q <= drain_head.c_addr;
    end else if (pp_start) begin
      row_q <= '0;
      beat_q <= '0;
      row_addr_q <= cmd_vpu_pp.dst_addr;
      beat_addr_q <= cmd_vpu_pp.dst_addr;
      recip_sent_q <= 1'b0;
    end else begin
      gap_q <= 1'b0;
      if (issue && recip_beat) begin
        recip_sent_q <= 1'b1;
      end else if (data_issue) begin
        gap_q <= CHUNK_GAP && job_pp_q && pp_reduce && !row_last_beat && (beat_q[1:0] == 2'd3);
        if (row_last_beat) begin
          row_q <= row_q + 17'd1;
          beat_q <= '0;
          row_addr_q <= row_addr_q + job_q.c_stride;
          beat_addr_q <= row_addr_q + job_q.c_stride;
          recip_sent_q <= 1'b0;
        end else begin
          beat_q <= beat_q + 17'd1;
          beat_addr_q <= beat_addr_q + (SPAD_ADDR_W'(LANES) << size_log);
        end
      end
    end
  end

  // where the beat lands in its line
  assign size_log = size_log_of(job_q.out_fmt);
  assign slot = LINE_SLOT_W'(beat_addr_q[LINE_OFS_W-1:0] >> (LANE_SHIFT + 32'(size_log)));
  assign slot_last = (slot == LINE_SLOT_W'((LINE_BYTES >> (LANE_SHIFT + 32'(size_log))) - 1));

  always_comb begin
    logic [31:0] row_value;

    row_value = src_row_value;
    ctrl_issue = '0;
    ctrl_issue.valid = issue;
    ctrl_issue.data = !recip_beat;
    ctrl_issue.recip = recip_beat;
    ctrl_issue.reduce = job_pp_q && pp_reduce && !recip_beat;
    ctrl_issue.max = pp_q.row_max;
    ctrl_issue.row_last = row_last_beat && !empty_job;
    ctrl_issue.last = job_last_beat;
    ctrl_issue.pp = job_pp_q;
    ctrl_issue.raw = (job_q.out_fmt == OUT_INT32) && !recip_beat;
    ctrl_issue.normalize = job_pp_q && pp_q.normalize;
    ctrl_issue.out_fmt = job_q.out_fmt;
    ctrl_issue.ovf_nan = job_q.ovf_nan;
    if (recip_beat) begin
      ctrl_issue.sfu_fn = SFU_RECIP;
    end else if (job_pp_q && pp_q.sub_exp) begin
      ctrl_issue.sfu_fn = SFU_EXP;
    end else begin
      ctrl_issue.sfu_fn = job_q.sfu_fn;
    end
    ctrl_issue.size_log = size_log;
    ctrl_issue.line = LINE_ADDR_W'(beat_addr_q >> LINE_OFS_W);
    ctrl_issue.slot = slot;
    ctrl_issue.flush = row_last_beat || slot_last || empty_job;
    for (int lane = 0; lane < LANES; lane++) begin
      if (job_pp_q) begin
        ctrl_issue.lane_valid[lane] = src_lane_valid[lane];
      end else begin
        ctrl_issue.lane_valid[lane] = !empty_job && (32'(beat_q) * LANES + lane < 32'(job_q.cols));
      end
    end

    // lane operands, a disabled step multiplies by one or adds -0
    if (job_pp_q) begin
      lane_fmt = pp_q.in_fmt;
    end else begin
      case (acc_vpu_row.kind)
        ACC_INT32: lane_fmt = PP_IN_INT32;
        ACC_UINT32: lane_fmt = PP_IN_UINT32;
        default: lane_fmt = PP_IN_FP32;
      endcase
    end
    if (ctrl_issue.raw || recip_beat) begin
      lane_fmt = PP_IN_FP32;
    end
    lane_offset = (job_pp_q && pp_q.sub_exp && !recip_beat) ? {~row_value[31], row_value[30:0]} :
        FP32_NEG_ZERO;
    for (int lane = 0; lane < LANES; lane++) begin
      if (recip_beat) begin
        lane_value[lane] = row_value;
      end else if (job_pp_q) begin
        lane_value[lane] = src_values[lane];
      end else begin
        lane_value[lane] = acc_vpu_row.data[32'(beat_q)*LANES+lane];
      end
      if (job_q.chan_scale && !recip_beat) begin
        lane_scale[lane] = job_pp_q ? src_scale[lane] : lookup_scale[lane];
      end else begin
        lane_scale[lane] = FP32_ONE;
      end
      if (job_q.bias && !recip_beat) begin
        lane_bias[lane] = job_pp_q ? src_bias[lane] : lookup_bias[lane];
      end else begin
        lane_bias[lane] = FP32_NEG_ZERO;
      end
    end
  end

  // issue register
  ctrl_t ctrl_s0;
  logic [LANES-1:0][31:0] value_s0;
  logic [LANES-1:0][31:0] scale_s0;
  logic [LANES-1:0][31:0] bias_s0;
  logic [31:0] offset_s0;
  jm_pp_in_fmt_e fmt_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s0 <= '0;
    end else if (abort) begin
      ctrl_s0 <= '0;
    end else begin
      ctrl_s0 <= ctrl_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      value_s0 <= lane_value;
      scale_s0 <= lane_scale;
      bias_s0 <= lane_bias;
      offset_s0 <= lane_offset;
      fmt_s0 <= lane_fmt;
    end
  end

  // lanes up to the special function
  ctrl_t ctrl_sfu;
  ctrl_t ctrl_norm;
  ctrl_t ctrl_fp;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lanes keep their own valids, the control pipes are the ones flushed on abort
  ctrl_t ctrl_out;
  logic [LANES-1:0] arg_valid;
  logic [LANES-1:0][31:0] arg;
  logic [LANES-1:0] result_valid;
  logic [LANES-1:0][31:0] result;
  logic [LANES-1:0] fp_valid;
  logic [LANES-1:0][31:0] fp_value;
  logic [LANES-1:0] code_valid;
  logic [LANES-1:0][31:0] code;
  logic [16:0] red_pending_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] recip_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_in
    jm_vpu_lane_in u_lane_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ctrl_s0.valid),
        .in_raw   (ctrl_s0.raw),
        .in_fmt   (fmt_s0),
        .in_value (value_s0[lane]),
        .in_scale (scale_s0[lane]),
        .in_bias  (bias_s0[lane]),
        .in_offset(offset_s0),
        .out_valid(arg_valid[lane]),
        .out_value(arg[lane])
    );
  end

  jm_vpu_pipe #(
      .T    (ctrl_t),
      .DEPTH(LANE_IN_LAT)
  ) u_ctrl_sfu (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (abort),
      .in_data (ctrl_s0),
      .out_data(ctrl_sfu)
  );

  // special function
  logic [LANES-1:0] sfu_valid;
  jm_sfu_fn_e [LANES-1:0] sfu_fn;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sfu_valid[lane] = ctrl_sfu.valid;
      sfu_fn[lane] = ctrl_sfu.sfu_fn;
    end
  end

  jm_sfu #(
      .LANES(LANES)
  ) u_sfu (
      .clk             (clk),
      .rst_n           (rst_n),
      .vpu_sfu_valid_s0(sfu_valid),
      .vpu_sfu_fn_s0   (sfu_fn),
      .vpu_sfu_arg_s0  (arg),
      .sfu_vpu_valid_o (result_valid),
      .sfu_vpu_result_o(result)
  );

  jm_vpu_pipe #(
      .T    (ctrl_t),
      .DEPTH(SFU_LATENCY)
  ) u_ctrl_norm (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (abort),
      .in_data (ctrl_sfu),
      .out_data(ctrl_norm)
  );

  // the reciprocal beat leaves the unit just ahead of its row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_q <= FP32_ONE;
    end else if (ctrl_norm.valid && ctrl_norm.recip) begin
      recip_q <= result[0];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_out
    jm_vpu_lane_out u_lane_out (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (ctrl_norm.valid && ctrl_norm.data),
        .in_raw      (ctrl_norm.raw),
        .in_value    (result[lane]),
        .in_recip    (ctrl_norm.normalize ? recip_q : FP32_ONE),
        .in_fmt      (ctrl_norm.out_fmt),
        .in_ovf_nan  (ctrl_norm.ovf_nan),
        .out_fp_valid(fp_valid[lane]),
        .out_fp      (fp_value[lane]),
        .out_valid   (code_valid[lane]),
        .out_code    (code[lane])
    );
  end

  jm_vpu_pipe #(
      .T    (ctrl_t),
      .DEPTH(NORM_LAT)
  ) u_ctrl_fp (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (abort),
      .in_data (ctrl_norm),
      .out_data(ctrl_fp)
  );

  jm_vpu_pipe #(
      .T    (ctrl_t),
      .DEPTH(CVT_LAT)
  ) u_ctrl_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (abort),
      .in_data (ctrl_fp),
      .out_data(ctrl_out)
  );

  // row reductions
  logic red_valid;
  logic [31:0] red_value;

  jm_vpu_reduce #(
      .LANES(LANES)
  ) u_reduce (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (abort),
      .in_valid     (ctrl_fp.valid && ctrl_fp.reduce),
      .in_max       (ctrl_fp.max),
      .in_row_last  (ctrl_fp.row_last),
      .in_lane_valid(ctrl_fp.lane_valid),
      .in_values    (fp_value),
      .out_valid    (red_valid),
      .out_value    (red_value)
  );

  // output side
  logic out_busy;

  jm_vpu_out #(
      .LANES      (LANES),
      .LINE_BYTES (LINE_BYTES),
      .LINE_ADDR_W(LINE_ADDR_W),
      .SLOT_BITS  (LINE_SLOT_W),
      .BEAT_DEPTH (BEAT_DEPTH)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .beat_valid     (ctrl_out.valid && ctrl_out.data && !abort),
      .beat_lane_valid(ctrl_out.lane_valid),
      .beat_size_log  (ctrl_out.size_log),
      .beat_line      (ctrl_out.line),
      .beat_slot      (ctrl_out.slot),
      .beat_flush     (ctrl_out.flush),
      .beat_row_last  (ctrl_out.row_last),
      .beat_last      (ctrl_out.last),
      .beat_pp        (ctrl_out.pp),
      .beat_codes     (code),
      .beat_count     (beat_fifo_count),
      .red_start      (pp_start),
      .red_start_addr (cmd_vpu_pp.red_addr),
      .red_start_rows (cmd_vpu_pp.rows),
      .red_valid      (red_valid),
      .red_value      (red_value),
      .pp_busy        (pp_busy_q),
      .pp_reduce      (pp_reduce),
      .wr_valid       (vpu_spad_wr_valid),
      .wr_ready       (spad_vpu_wr_ready),
      .wr_req_write   (vpu_spad_wr.write),
      .wr_req_line    (vpu_spad_wr.line),
      .wr_req_mask    (vpu_spad_wr.mask),
      .wr_req_data    (vpu_spad_wr.data),
      .drain_done     (vpu_seq_done_valid),
      .drain_row_done (vpu_seq_row_done),
      .pp_done_valid  (vpu_cmd_done_valid),
      .busy           (out_busy)
  );

  // beats between issue and the queue, for the credit
  assign beat_exit = ctrl_out.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (abort) begin
      inflight_q <= '0;
    end else if (issue != beat_exit) begin
      inflight_q <= issue ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  // rows whose reduction is still to come
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_pending_q <= '0;
    end else if (abort) begin
      red_pending_q <= '0;
    end else if ((issue && ctrl_issue.reduce && ctrl_issue.row_last) != red_valid) begin
      red_pending_q <= red_valid ? red_pending_q - 17'd1 : red_pending_q + 17'd1;
    end
  end

  assign vpu_cmd_done.job = pp_q.job;
  assign vpu_cmd_done.error = 1'b0;
  assign vpu_cmd_done.cause = CAUSE_NONE;
  assign vpu_cmd_done.addr = '0;

  assign idle = !job_active_q && !drain_head_valid && !vec_head_valid && !src_busy &&
      (inflight_q == '0) && !out_busy && (red_pending_q == '0) && !pp_busy_q &&
      (beat_fifo_count == '0) && !rd_hold_valid_q && (rd_live_q == '0);
  assign vpu_seq_idle = idle && !vec_busy;

endmodule
