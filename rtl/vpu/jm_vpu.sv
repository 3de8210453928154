module jm_vpu
  import jm_pkg::*;
  import jm_vpu_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input logic cmd_eng_abort,

    input  logic      seq_vpu_drain_valid,
    output logic      seq_vpu_drain_ready,
    input  jm_drain_t seq_vpu_drain,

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
    input  jm_cfg#(BUILD)::drain_row_t acc_vpu_row,

    output logic                      vpu_spad_rd_valid,
    input  logic                      spad_vpu_rd_ready,
    output jm_cfg#(BUILD)::spad_req_t vpu_spad_rd,
    input  logic                      spad_vpu_data_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_vpu_data,

    output logic                      vpu_spad_wr_valid,
    input  logic                      spad_vpu_wr_ready,
    output jm_cfg#(BUILD)::spad_req_t vpu_spad_wr
);

  typedef jm_vpu_cfg#(BUILD) vcfg;
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned LANES = jm_lanes(BUILD);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD)) - LINE_OFS_W;
  localparam int unsigned WORD_W = $clog2(LINE_BYTES / 4);
  localparam int unsigned ROW_BEAT_W = $clog2(jm_array_dim(BUILD) / LANES);
  localparam int unsigned LINE_SLOT_W = $clog2(LINE_BYTES / LANES);

  typedef vcfg::drain_ctrl_t drain_ctrl_t;
  typedef vcfg::vec_req_t vec_req_t;
  typedef vcfg::ctrl_t ctrl_t;
  typedef vcfg::operands_t operands_t;
  typedef vcfg::src_beat_t src_beat_t;

  logic abort;

  assign abort = cmd_eng_abort;

  // drain queue
  drain_ctrl_t drain_head;
  vec_req_t vec_head;
  logic drain_head_valid;
  logic vec_head_valid;
  logic vec_pop;
  logic drain_start;

  jm_vpu_intake #(
      .BUILD(BUILD)
  ) u_intake (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .seq_vpu_drain_valid(seq_vpu_drain_valid),
      .seq_vpu_drain_ready(seq_vpu_drain_ready),
      .seq_vpu_drain      (seq_vpu_drain),
      .drain_valid        (drain_head_valid),
      .drain_ready        (drain_start),
      .drain              (drain_head),
      .vec_valid          (vec_head_valid),
      .vec_ready          (vec_pop),
      .vec                (vec_head)
  );

  // vectors of each drain, read ahead of its rows
  logic buf_valid;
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
  logic job_buf;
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
      .req_valid     (vec_head_valid),
      .req_ready     (vec_pop),
      .req_cmd_first (vec_head.cmd_first),
      .req_scale     (vec_head.scale),
      .req_bias      (vec_head.bias),
      .req_lines     (vec_head.lines),
      .req_scale_line(vec_head.scale_line),
      .req_bias_line (vec_head.bias_line),
      .buf_valid     (buf_valid),
      .buf_ready     (drain_start),
      .buf_index     (buf_index),
      .release_valid (release_valid),
      .release_index (job_buf),
      .rd_valid      (vec_rd_valid),
      .rd_ready      (vec_rd_ready),
      .rd_line       (vec_rd_line),
      .rsp_valid     (vec_rsp_valid),
      .rsp_data      (spad_vpu_data.data),
      .lookup_index  (job_buf),
      .lookup_beat   (drain_beat),
      .lookup_scale  (lookup_scale),
      .lookup_bias   (lookup_bias),
      .busy          (vec_busy)
  );

  // post-process source rows, vectors and row values
  logic pp_start;
  logic src_rd_valid;
  logic src_rd_ready;
  logic [LINE_ADDR_W-1:0] src_rd_line;
  logic src_rsp_valid;
  logic src_beat_valid;
  logic src_beat_ready;
  src_beat_t src_beat;
  logic src_busy;
  logic [SPAD_ADDR_W-1:0] pp_bias_addr;

  assign cmd_vpu_pp_ready = pp_start;
  assign pp_bias_addr = cmd_vpu_pp.chan_scale ? jm_vpu_line_up(
      cmd_vpu_pp.vec_addr + SPAD_ADDR_W'({cmd_vpu_pp.cols, 2'b00}), LINE_BYTES
  ) : cmd_vpu_pp.vec_addr;

  jm_vpu_src #(
      .LANES      (LANES),
      .LINE_BYTES (LINE_BYTES),
      .LINE_ADDR_W(LINE_ADDR_W),
      .HOLD_LINES (HOLD_LINES)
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
      .beat_values         (src_beat.values),
      .beat_scale          (src_beat.scale),
      .beat_bias           (src_beat.bias),
      .beat_row_value      (src_beat.row_value),
      .beat_lane_valid     (src_beat.lane_valid),
      .beat_row_first      (src_beat.row_first),
      .beat_row_last       (src_beat.row_last),
      .beat_last           (src_beat.last),
      .busy                (src_busy)
  );

  // scratchpad reads
  logic rd_busy;
  logic [jm_cfg#(BUILD)::BANK_W-1:0] rd_bank;

  jm_vpu_rd #(
      .BUILD(BUILD)
  ) u_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .vec_rd_valid       (vec_rd_valid),
      .vec_rd_ready       (vec_rd_ready),
      .vec_rd_line        (vec_rd_line),
      .vec_rsp_valid      (vec_rsp_valid),
      .src_rd_valid       (src_rd_valid),
      .src_rd_ready       (src_rd_ready),
      .src_rd_line        (src_rd_line),
      .src_rsp_valid      (src_rsp_valid),
      .vpu_spad_rd_valid  (vpu_spad_rd_valid),
      .spad_vpu_rd_ready  (spad_vpu_rd_ready),
      .vpu_spad_rd        (vpu_spad_rd),
      .spad_vpu_data_valid(spad_vpu_data_valid),
      .rd_bank            (rd_bank),
      .busy               (rd_busy)
  );

  // issue stage
  logic credit;
  logic issue;
  logic issue_reduce_row_last;
  ctrl_t ctrl_s0;
  operands_t operands_s0;
  logic job_active;
  /* verilator lint_off UNUSEDSIGNAL */
  // job position for the bound checker
  logic job_pp;
  logic [16:0] job_row;
  logic [16:0] job_rows;
  logic row_last_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pp_busy;
  logic pp_reduce;
  jm_pp_in_fmt_e pp_in_fmt;
  jm_job_t pp_job;

  jm_vpu_issue #(
      .BUILD(BUILD)
  ) u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .abort                (abort),
      .drain_valid          (drain_head_valid),
      .drain                (drain_head),
      .buf_valid            (buf_valid),
      .buf_index            (buf_index),
      .drain_start          (drain_start),
      .cmd_vpu_pp_valid     (cmd_vpu_pp_valid),
      .cmd_vpu_pp           (cmd_vpu_pp),
      .pp_start             (pp_start),
      .pp_done              (vpu_cmd_done_valid),
      .src_beat_valid       (src_beat_valid),
      .src_beat_ready       (src_beat_ready),
      .src_beat             (src_beat),
      .acc_vpu_row_valid    (acc_vpu_row_valid),
      .acc_vpu_row_ready    (acc_vpu_row_ready),
      .acc_vpu_row          (acc_vpu_row),
      .job_buf              (job_buf),
      .drain_beat           (drain_beat),
      .lookup_scale         (lookup_scale),
      .lookup_bias          (lookup_bias),
      .release_valid        (release_valid),
      .credit               (credit),
      .issue                (issue),
      .issue_reduce_row_last(issue_reduce_row_last),
      .ctrl_s0              (ctrl_s0),
      .operands_s0          (operands_s0),
      .job_active           (job_active),
      .job_pp               (job_pp),
      .job_row              (job_row),
      .job_rows             (job_rows),
      .row_last_beat        (row_last_beat),
      .pp_busy              (pp_busy),
      .pp_reduce            (pp_reduce),
      .pp_in_fmt            (pp_in_fmt),
      .pp_job               (pp_job)
  );

  // lanes up to the special function
  ctrl_t ctrl_sfu;
  ctrl_t ctrl_norm;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lanes keep their own valids, the control pipes are the ones flushed on abort
  ctrl_t ctrl_out;
  logic [LANES-1:0] arg_valid;
  logic [LANES-1:0] result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [16:0] red_pending_q;
  logic [LANES-1:0][31:0] arg;
  logic [LANES-1:0][31:0] result;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_in
    jm_vpu_lane_in u_lane_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ctrl_s0.valid),
        .in_raw   (ctrl_s0.raw),
        .in_fmt   (operands_s0.fmt),
        .in_value (operands_s0.value[lane]),
        .in_scale (operands_s0.scale[lane]),
        .in_bias  (operands_s0.bias[lane]),
        .in_offset(operands_s0.offset),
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

  // normalize, conversion and row reductions
  logic [LANES-1:0][31:0] code;
  logic red_valid;
  logic [31:0] red_value;

  jm_vpu_lanes_out #(
      .BUILD(BUILD)
  ) u_lanes_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .ctrl_norm(ctrl_norm),
      .result   (result),
      .ctrl_out (ctrl_out),
      .code     (code),
      .red_valid(red_valid),
      .red_value(red_value)
  );

  // output side
  logic out_busy;
  logic [BEAT_COUNT_W-1:0] beat_fifo_count;
  logic wr_may_defer;

  // Only a source line per beat leaves the read without slack. Otherwise the read keeps
  // yielding its bank to the write, which costs it nothing.
  assign wr_may_defer = (LANES * 4 == LINE_BYTES) && (pp_in_fmt != PP_IN_BF16);

  jm_vpu_out #(
      .BUILD      (BUILD),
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
      .pp_busy        (pp_busy),
      .pp_reduce      (pp_reduce),
      .rd_valid       (vpu_spad_rd_valid),
      .rd_bank        (rd_bank),
      .wr_may_defer   (wr_may_defer),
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
  logic [BEAT_COUNT_W-1:0] inflight_q;
  logic beat_exit;

  assign beat_exit = ctrl_out.valid;
  assign credit = (32'(inflight_q) + 32'(beat_fifo_count) + 1 < BEAT_DEPTH);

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
    end else if (issue_reduce_row_last != red_valid) begin
      red_pending_q <= red_valid ? red_pending_q - 17'd1 : red_pending_q + 17'd1;
    end
  end

  assign vpu_cmd_done.job = pp_job;
  assign vpu_cmd_done.error = 1'b0;
  assign vpu_cmd_done.cause = CAUSE_NONE;
  assign vpu_cmd_done.addr = '0;

  assign idle = !job_active && !drain_head_valid && !vec_head_valid && !src_busy &&
      (inflight_q == '0) && !out_busy && (red_pending_q == '0) && !pp_busy &&
      (beat_fifo_count == '0) && !rd_busy;
  assign vpu_seq_idle = idle && !vec_busy;

endmodule
