module jm_vpu_issue
  import jm_pkg::*;
  import jm_vpu_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic                            drain_valid,
    input  jm_vpu_cfg#(BUILD)::drain_ctrl_t drain,
    input  logic                            buf_valid,
    input  logic                            buf_index,
    output logic                            drain_start,

    input  logic        cmd_vpu_pp_valid,
    input  jm_pp_desc_t cmd_vpu_pp,
    output logic        pp_start,
    input  logic        pp_done,

    input  logic                          src_beat_valid,
    output logic                          src_beat_ready,
    input  jm_vpu_cfg#(BUILD)::src_beat_t src_beat,

    input  logic                       acc_vpu_row_valid,
    output logic                       acc_vpu_row_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // rows arrive in order, so the row index and last flag are not needed
    input  jm_cfg#(BUILD)::drain_row_t acc_vpu_row,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                                            job_buf,
    output logic [jm_vpu_cfg#(BUILD)::ROW_BEAT_W-1:0]       drain_beat,
    input  logic [     jm_vpu_cfg#(BUILD)::LANES-1:0][31:0] lookup_scale,
    input  logic [     jm_vpu_cfg#(BUILD)::LANES-1:0][31:0] lookup_bias,
    output logic                                            release_valid,

    input  logic                          credit,
    output logic                          issue,
    output logic                          issue_reduce_row_last,
    output jm_vpu_cfg#(BUILD)::ctrl_t     ctrl_s0,
    output jm_vpu_cfg#(BUILD)::operands_t operands_s0,

    output logic                 job_active,
    output logic                 job_pp,
    output logic          [16:0] job_row,
    output logic          [16:0] job_rows,
    output logic                 row_last_beat,
    output logic                 pp_busy,
    output logic                 pp_reduce,
    output jm_pp_in_fmt_e        pp_in_fmt,
    output jm_job_t              pp_job
);

  typedef jm_vpu_cfg#(BUILD) vcfg;
  localparam int unsigned LANES = jm_lanes(BUILD);
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD)) - LINE_OFS_W;
  localparam int unsigned ROW_BEAT_W = $clog2(jm_array_dim(BUILD) / LANES);
  localparam int unsigned LINE_SLOT_W = $clog2(LINE_BYTES / LANES);

  typedef vcfg::drain_ctrl_t drain_ctrl_t;
  typedef vcfg::ctrl_t ctrl_t;
  typedef vcfg::operands_t operands_t;

  // With one chunk per beat, a reduced row comes back to the same partial every fourth beat,
  // inside the adder latency, so a post-process reduction pauses one cycle after every fourth
  // beat.
  localparam bit CHUNK_GAP = (16 / LANES) * 4 < 5;

  function automatic logic [1:0] size_log_of(jm_out_fmt_e fmt);
    case (fmt)
      OUT_INT32, OUT_FP32: return 2'd2;
      OUT_BF16: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // job and beat position
  /* verilator lint_off UNUSEDSIGNAL */
  // the start address goes to the row counters
  drain_ctrl_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_active_q;
  logic job_pp_q;
  logic job_buf_q;
  logic [16:0] row_q;
  logic [16:0] beat_q;
  logic [16:0] beats_per_row;
  logic [SPAD_ADDR_W-1:0] row_addr_q;
  logic [SPAD_ADDR_W-1:0] beat_addr_q;
  logic recip_sent_q;
  logic gap_q;
  logic recip_beat;
  logic source_valid;
  logic data_issue;
  logic job_last_beat;
  logic empty_job;
  logic [1:0] size_log;
  logic [LINE_SLOT_W-1:0] slot;
  logic slot_last;
  ctrl_t ctrl_issue;
  operands_t operands;

  // post-process command, one at a time until its last write
  /* verilator lint_off UNUSEDSIGNAL */
  // the source reader and the output side take the addresses and sizes at the start
  jm_pp_desc_t pp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pp_busy_q;

  assign pp_reduce = pp_q.row_max || pp_q.row_sum;
  assign pp_start = !job_active_q && !drain_valid && cmd_vpu_pp_valid && !pp_busy_q && !abort;
  assign pp_busy = pp_busy_q;
  assign pp_job = pp_q.job;
  assign pp_in_fmt = pp_q.in_fmt;

  always_ff @(posedge clk) begin
    if (pp_start) begin
      pp_q <= cmd_vpu_pp;
    end
  end

  assign drain_start = !job_active_q && drain_valid && buf_valid && !abort;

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
        job_q <= drain;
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
      if (pp_done) begin
        pp_busy_q <= 1'b0;
      end
    end
  end

  assign job_active = job_active_q;
  assign job_pp = job_pp_q;
  assign job_buf = job_buf_q;
  assign job_row = row_q;
  assign job_rows = job_pp_q ? pp_q.rows : 17'(job_q.rows);
  assign beats_per_row = 17'((18'(job_q.cols) + 18'(LANES - 1)) >> LANE_SHIFT);
  assign empty_job = !job_pp_q && (job_q.rows == '0);
  assign row_last_beat = job_pp_q ? src_beat.row_last : (beat_q + 17'd1 == beats_per_row);
  assign job_last_beat = empty_job || (job_pp_q ? src_beat.last :
      (row_last_beat && (row_q + 17'd1 == job_rows)));
  assign drain_beat = ROW_BEAT_W'(beat_q);
  assign release_valid = data_issue && !job_pp_q && job_last_beat;

  // a post-process row with normalize starts with the reciprocal of its row value
  assign recip_beat = job_pp_q && pp_q.normalize && src_beat.row_first && !recip_sent_q;
  assign source_valid = job_pp_q ? src_beat_valid : (empty_job || acc_vpu_row_valid);
  assign issue = job_active_q && source_valid && credit && !gap_q && !abort;
  assign data_issue = issue && !recip_beat;
  assign src_beat_ready = job_pp_q && data_issue;
  assign acc_vpu_row_ready = abort ||
      (job_active_q && !job_pp_q && !empty_job && data_issue && row_last_beat);
  assign issue_reduce_row_last = issue && ctrl_issue.reduce && ctrl_issue.row_last;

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
      row_addr_q <= drain.c_addr;
      beat_addr_q <= drain.c_addr;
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

    row_value = src_beat.row_value;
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
        ctrl_issue.lane_valid[lane] = src_beat.lane_valid[lane];
      end else begin
        ctrl_issue.lane_valid[lane] = !empty_job && (32'(beat_q) * LANES + lane < 32'(job_q.cols));
      end
    end

    // lane operands, a disabled step multiplies by one or adds -0
    if (job_pp_q) begin
      operands.fmt = pp_q.in_fmt;
    end else begin
      case (acc_vpu_row.kind)
        ACC_INT32: operands.fmt = PP_IN_INT32;
        ACC_UINT32: operands.fmt = PP_IN_UINT32;
        default: operands.fmt = PP_IN_FP32;
      endcase
    end
    if (ctrl_issue.raw || recip_beat) begin
      operands.fmt = PP_IN_FP32;
    end
    operands.offset = (job_pp_q && pp_q.sub_exp && !recip_beat) ?
        {~row_value[31], row_value[30:0]} : FP32_NEG_ZERO;
    for (int lane = 0; lane < LANES; lane++) begin
      if (recip_beat) begin
        operands.value[lane] = row_value;
      end else if (job_pp_q) begin
        operands.value[lane] = src_beat.values[lane];
      end else begin
        operands.value[lane] = acc_vpu_row.data[32'(beat_q)*LANES+lane];
      end
      if (job_q.chan_scale && !recip_beat) begin
        operands.scale[lane] = job_pp_q ? src_beat.scale[lane] : lookup_scale[lane];
      end else begin
        operands.scale[lane] = FP32_ONE;
      end
      if (job_q.bias && !recip_beat) begin
        operands.bias[lane] = job_pp_q ? src_beat.bias[lane] : lookup_bias[lane];
      end else begin
        operands.bias[lane] = FP32_NEG_ZERO;
      end
    end
  end

  // issue register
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
      operands_s0 <= operands;
    end
  end

endmodule
