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
    // scale, bias and narrow formats are not built yet
    input  jm_drain_t seq_vpu_drain,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic vpu_seq_done_valid,
    output logic vpu_seq_idle,

    input  logic                       acc_vpu_row_valid,
    output logic                       acc_vpu_row_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // row index and last flag are not needed here
    input  jm_cfg#(BUILD)::drain_row_t acc_vpu_row,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      vpu_spad_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // post-process command reads are not built yet
    input  logic                      spad_vpu_rd_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output jm_cfg#(BUILD)::spad_req_t vpu_spad_rd,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      spad_vpu_data_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_vpu_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      vpu_spad_wr_valid,
    input  logic                      spad_vpu_wr_ready,
    output jm_cfg#(BUILD)::spad_req_t vpu_spad_wr
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned LANES = jm_lanes(BUILD);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD)) - LINE_OFS_W;
  localparam int unsigned VALUE_BYTES = 4;
  localparam int unsigned LINE_VALUES = LINE_BYTES / VALUE_BYTES;
  localparam int unsigned BEATS_PER_LINE = LINE_VALUES / LANES;
  localparam int unsigned BEATS_PER_ROW = COLS / LANES;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_ROW);
  localparam int unsigned PART_SHIFT = $clog2(BEATS_PER_LINE);
  localparam int unsigned PART_W = (BEATS_PER_LINE > 1) ? PART_SHIFT : 1;
  localparam int unsigned DRAIN_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 2;

  typedef cfg::pp_lanes_t pp_lanes_t;

  typedef struct packed {
    jm_out_fmt_e out_fmt;
    logic ovf_nan;
    logic [9:0] rows;
    logic [16:0] n_valid;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] stride;
  } drain_ctrl_t;

  typedef struct packed {
    logic valid;
    logic empty;
    logic [PART_W-1:0] part;
    logic [LINE_ADDR_W-1:0] line;
    logic [LANES-1:0] lane_valid;
  } beat_ctrl_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_VALUES-1:0][31:0] data;
    logic write;
    logic last;
  } out_entry_t;

  logic abort;

  drain_ctrl_t drain_in;
  drain_ctrl_t drain_head;
  logic drain_head_valid;
  logic drain_head_ready;
  logic drain_in_ready;

  logic active_q;
  logic [9:0] rows_done_q;
  logic [BEAT_W-1:0] beat_q;
  logic [LINE_ADDR_W-1:0] row_line_q;
  logic empty_drain;
  logic row_last_beat;
  logic drain_last_beat;
  logic beat_valid;
  logic beat_ready;
  logic beat_take;
  beat_ctrl_t beat_ctrl;
  pp_lanes_t beat_lanes;

  beat_ctrl_t ctrl_s1;
  pp_lanes_t lanes_s1;
  logic line_done_s1;
  logic push_s1;
  logic ready_s1;

  logic [LINE_VALUES-1:0][31:0] line_data;
  logic [LINE_VALUES-1:0] line_valid;

  out_entry_t out_push;
  logic out_in_ready;
  logic out_valid;
  logic out_ready;
  out_entry_t out_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // the fifo flags are enough here
  logic [$clog2(DRAIN_DEPTH+1)-1:0] drain_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // fp32 output of an fp32 sum, other sums pass raw
  function automatic logic [31:0] convert(logic [31:0] value, jm_acc_kind_e kind,
                                          jm_out_fmt_e out_fmt, logic ovf_nan);
    logic is_nan;
    logic is_inf;

    is_nan  = (value[30:23] == 8'hFF) && (value[22:0] != '0);
    is_inf  = (value[30:23] == 8'hFF) && (value[22:0] == '0);
    convert = value;
    if (kind == ACC_FP32 && out_fmt == OUT_FP32) begin
      if (is_nan) begin
        convert = 32'h7FC0_0000;
      end else if (is_inf && !ovf_nan) begin
        convert = {value[31], 31'h7F7F_FFFF};
      end
    end
  endfunction

  assign abort = cmd_eng_abort;

  // drain queue, addresses kept in lines
  assign drain_in.out_fmt = seq_vpu_drain.out.out_fmt;
  assign drain_in.ovf_nan = seq_vpu_drain.out.ovf_nan;
  assign drain_in.rows = seq_vpu_drain.rows;
  assign drain_in.n_valid = seq_vpu_drain.n_valid;
  assign drain_in.line = seq_vpu_drain.c_addr[LINE_OFS_W+:LINE_ADDR_W];
  assign drain_in.stride = seq_vpu_drain.c_stride[LINE_OFS_W+:LINE_ADDR_W];

  jm_fifo #(
      .T    (drain_ctrl_t),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (seq_vpu_drain_valid),
      .in_ready (drain_in_ready),
      .in_data  (drain_in),
      .out_valid(drain_head_valid),
      .out_ready(drain_head_ready),
      .out_data (drain_head),
      .count    (drain_count)
  );

  // drops new drains while aborting
  assign seq_vpu_drain_ready = drain_in_ready || abort;

  // beats of L values, BEATS_PER_ROW to a row
  assign empty_drain = (drain_head.rows == '0);
  assign row_last_beat = (beat_q == BEAT_W'(BEATS_PER_ROW - 1));
  assign drain_last_beat = empty_drain || (row_last_beat && (rows_done_q == drain_head.rows - 10'd1));
  assign beat_valid = active_q && (empty_drain || acc_vpu_row_valid);
  assign beat_take = beat_valid && beat_ready && !abort;
  assign drain_head_ready = beat_take && drain_last_beat;
  assign acc_vpu_row_ready = abort || (active_q && !empty_drain && beat_ready && row_last_beat);

  always_comb begin
    logic [BEAT_W-1:0] line_in_row;

    line_in_row = beat_q >> PART_SHIFT;
    beat_ctrl.valid = 1'b1;
    beat_ctrl.empty = empty_drain;
    beat_ctrl.part = PART_W'(beat_q & BEAT_W'(BEATS_PER_LINE - 1));
    beat_ctrl.line = row_line_q + LINE_ADDR_W'(line_in_row);
    for (int lane = 0; lane < LANES; lane++) begin
      beat_ctrl.lane_valid[lane] = !empty_drain
          && (32'(beat_q) * LANES + lane < 32'(drain_head.n_valid));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      beat_lanes.data[lane] = convert(
        acc_vpu_row.data[beat_q*LANES+lane],
        acc_vpu_row.kind,
        drain_head.out_fmt,
        drain_head.ovf_nan
      );
    end
    beat_lanes.last = drain_last_beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      rows_done_q <= '0;
      beat_q <= '0;
      row_line_q <= '0;
    end else if (abort) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (!active_q) begin
      if (drain_head_valid) begin
        active_q <= 1'b1;
        rows_done_q <= '0;
        beat_q <= '0;
        row_line_q <= drain_head.line;
      end
    end else if (beat_take) begin
      beat_q <= row_last_beat ? '0 : beat_q + 1'b1;
      if (row_last_beat) begin
        rows_done_q <= rows_done_q + 10'd1;
        row_line_q  <= row_line_q + drain_head.stride;
      end
      if (drain_last_beat) begin
        active_q <= 1'b0;
      end
    end
  end

  // lane stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s1 <= '0;
    end else if (abort) begin
      ctrl_s1.valid <= 1'b0;
    end else if (ready_s1) begin
      ctrl_s1.valid <= beat_take;
      if (beat_take) begin
        ctrl_s1 <= beat_ctrl;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && ready_s1) begin
      lanes_s1 <= beat_lanes;
    end
  end

  // line assembly
  assign line_done_s1 = ctrl_s1.empty || (ctrl_s1.part == PART_W'(BEATS_PER_LINE - 1));
  assign push_s1 = ctrl_s1.valid && line_done_s1;
  assign ready_s1 = !push_s1 || out_in_ready;
  assign beat_ready = ready_s1;

  if (BEATS_PER_LINE > 1) begin : g_pack
    logic [LINE_VALUES-LANES-1:0][31:0] pack_data_q;
    logic [LINE_VALUES-LANES-1:0] pack_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pack_valid_q <= '0;
      end else if (ctrl_s1.valid && !line_done_s1) begin
        pack_valid_q[ctrl_s1.part*LANES+:LANES] <= ctrl_s1.lane_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (ctrl_s1.valid && !line_done_s1) begin
        pack_data_q[ctrl_s1.part*LANES+:LANES] <= lanes_s1.data;
      end
    end

    assign line_data  = {lanes_s1.data, pack_data_q};
    assign line_valid = {ctrl_s1.lane_valid, pack_valid_q};
  end else begin : g_direct
    assign line_data  = lanes_s1.data;
    assign line_valid = ctrl_s1.lane_valid;
  end

  always_comb begin
    out_push.line = ctrl_s1.line;
    out_push.data = line_data;
    for (int value = 0; value < LINE_VALUES; value++) begin
      out_push.mask[value*VALUE_BYTES+:VALUE_BYTES] = {VALUE_BYTES{line_valid[value]}};
    end
    out_push.write = !ctrl_s1.empty && (line_valid != '0);
    out_push.last  = lanes_s1.last;
  end

  // line writes, a line past n_valid is dropped here
  jm_fifo #(
      .T    (out_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (push_s1 && !abort),
      .in_ready (out_in_ready),
      .in_data  (out_push),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign vpu_spad_wr_valid = out_valid && out_head.write;
  assign vpu_spad_wr.write = 1'b1;
  assign vpu_spad_wr.line = out_head.line;
  assign vpu_spad_wr.mask = out_head.mask;
  assign vpu_spad_wr.data = out_head.data;
  assign out_ready = !out_head.write || spad_vpu_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vpu_seq_done_valid <= 1'b0;
    end else begin
      vpu_seq_done_valid <= !abort && out_valid && out_ready && out_head.last;
    end
  end

  assign vpu_seq_idle = !drain_head_valid && !active_q && !ctrl_s1.valid && !out_valid
      && !vpu_seq_done_valid;

  // post-process reads
  assign vpu_spad_rd_valid = 1'b0;
  assign vpu_spad_rd = '0;

endmodule
