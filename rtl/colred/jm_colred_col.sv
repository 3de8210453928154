module jm_colred_col
  import jm_pkg::*;
  import jm_array_pkg::*;
#(
    parameter jm_build_e   BUILD = JM_BUILD_LARGE,
    parameter int unsigned COL   = 0
) (
    input logic clk,
    input logic rst_n,

    input jm_cfg#(BUILD)::psum_t array_colred_psum,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the first half of the small build's columns takes a pair, and only the
    // large build uses more than one scale per column
    input jm_lane_t array_colred_pair_upper,
    input jm_lane_t array_colred_pair_lower,

    input logic                       feed_colred_scale_valid,
    input logic                       feed_colred_scale_bank,
    input logic [BLOCKS_MAX-1:0][7:0] feed_colred_scale,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic colred_col_commit_valid,
    input logic colred_col_commit_bank,

    output jm_cfg#(BUILD)::acc_upd_t colred_acc_upd
);

  typedef jm_cfg#(BUILD) cfg;
  typedef cfg::psum_t psum_t;
  typedef cfg::acc_upd_t acc_upd_t;

  localparam bit LARGE = (BUILD == JM_BUILD_LARGE);
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam bit PAIRED = !LARGE && (COL < COLS / 2);
  localparam bit PAIR_HALF = !LARGE && (COL >= COLS / 2);
  localparam int unsigned BLOCKS = LARGE ? BLOCKS_MAX : 1;
  localparam int unsigned WIDE_BLOCKS = LARGE ? 2 : 1;
  localparam int unsigned EXP_W = 10;
  localparam int unsigned ROUND_STAGES = 5;

  typedef logic [BLOCKS-1:0][7:0] scales_t;

  typedef struct packed {
    logic nan;
    logic pinf;
    logic ninf;
  } special_t;

  function automatic logic signed [EXP_W-1:0] lsb_exponent(jm_in_fmt_e a_fmt, jm_in_fmt_e b_fmt);
    if (a_fmt == FMT_E2M1 && b_fmt == FMT_E2M1) begin
      return -EXP_W'(2);
    end else if (a_fmt == FMT_E4M3 && b_fmt == FMT_E4M3) begin
      return -EXP_W'(18);
    end else if (a_fmt == FMT_E5M2 && b_fmt == FMT_E5M2) begin
      return -EXP_W'(32);
    end else begin
      return -EXP_W'(25);
    end
  endfunction

  function automatic special_t lane_special(logic nan, logic pinf, logic ninf);
    return '{nan: nan, pinf: pinf, ninf: ninf};
  endfunction

  function automatic logic [LANE_W-1:0] fp4_lane(logic [FP4_LANE_W-1:0] lane);
    return LANE_W'($signed(lane));
  endfunction

  // B scales, a write waits in pending until the rows launched before it have passed
  scales_t scale_pending_q[2];
  scales_t scale_active_q [2];

  always_ff @(posedge clk) begin
    if (feed_colred_scale_valid) begin
      scale_pending_q[feed_colred_scale_bank] <= feed_colred_scale[BLOCKS-1:0];
    end
    if (colred_col_commit_valid) begin
      scale_active_q[colred_col_commit_bank] <= scale_pending_q[colred_col_commit_bank];
    end
  end

  // row mode
  psum_t psum;
  logic int_mode;
  logic fp4_mode;
  logic split;
  logic valid;
  jm_acc_kind_e kind;
  logic [2:0] count;
  scales_t scale_b;

  assign psum = array_colred_psum;
  assign int_mode = is_int8(psum.tag.a_fmt) && is_int8(psum.tag.b_fmt);
  assign fp4_mode = (psum.tag.a_fmt == FMT_E2M1) && (psum.tag.b_fmt == FMT_E2M1);
  assign split = !LARGE && is_fp8(psum.tag.a_fmt) && is_fp8(psum.tag.b_fmt);
  assign valid = psum.valid && !(PAIR_HALF && split);
  assign scale_b = scale_active_q[psum.bank];

  always_comb begin
    if (int_mode) begin
      kind  = (psum.tag.a_fmt == FMT_UINT8 && psum.tag.b_fmt == FMT_UINT8) ? ACC_UINT32 : ACC_INT32;
      count = 3'd1;
    end else begin
      kind  = ACC_FP32;
      count = !LARGE ? 3'd1 : fp4_mode ? 3'd4 : 3'd2;
    end
  end

  // stage one: lane combine and block exponents
  logic [WIDE_BLOCKS-1:0][LANE_W-1:0] wide_value;
  special_t [BLOCKS-1:0] block_special;
  logic [BLOCKS-1:0][EXP_W-1:0] block_exponent;
  logic [BLOCKS-1:0] scale_nan;

  if (LARGE) begin : g_large_combine
    always_comb begin
      if (int_mode) begin
        wide_value[0] = LANE_W'(psum.upper.value[31:0] + psum.lower.value[31:0]);
      end else if (fp4_mode) begin
        wide_value[0] = fp4_lane(psum.upper.value[0+:FP4_LANE_W]);
      end else begin
        wide_value[0] = psum.upper.value;
      end
      wide_value[1] = fp4_mode ? fp4_lane(psum.upper.value[FP4_LANE_W+:FP4_LANE_W]) :
          psum.lower.value;
      block_special[0] = lane_special(psum.upper.nan, psum.upper.pinf, psum.upper.ninf);
      block_special[1] = fp4_mode ? lane_special(psum.upper.nan, psum.upper.pinf, psum.upper.ninf) :
          lane_special(psum.lower.nan, psum.lower.pinf, psum.lower.ninf);
      block_special[2] = lane_special(psum.lower.nan, psum.lower.pinf, psum.lower.ninf);
      block_special[3] = lane_special(psum.lower.nan, psum.lower.pinf, psum.lower.ninf);
    end
  end else begin : g_small_combine
    logic [LANE_W-1:0] upper;
    logic [LANE_W-1:0] lower;

    assign upper = fp4_mode ? fp4_lane(psum.upper.value[0+:FP4_LANE_W]) : psum.upper.value;
    assign lower = fp4_mode ? fp4_lane(psum.lower.value[0+:FP4_LANE_W]) : psum.lower.value;
    jm_prefix_add #(
        .WIDTH(LANE_W)
    ) u_add (
        .a       (upper),
        .b       (lower),
        .carry_in(1'b0),
        .sum     (wide_value[0])
    );
    assign block_special[0] = lane_special(
        psum.upper.nan, psum.upper.pinf, psum.upper.ninf
    ) | lane_special(
        psum.lower.nan, psum.lower.pinf, psum.lower.ninf
    );
  end

  for (genvar block = 0; block < BLOCKS; block++) begin : g_exponent
    assign block_exponent[block] = lsb_exponent(
        psum.tag.a_fmt, psum.tag.b_fmt
    ) + EXP_W'(psum.a_scale[block]) + EXP_W'(scale_b[block]) - EXP_W'(254);
    assign scale_nan[block] = (psum.a_scale[block] == 8'hFF) || (scale_b[block] == 8'hFF);
  end

  typedef struct packed {
    jm_tag_t tag;
    jm_acc_kind_e kind;
    logic [2:0] count;
    logic int_mode;
  } ctrl_t;

  logic valid_s1;
  ctrl_t ctrl_s1;
  logic split_s1;
  logic [WIDE_BLOCKS-1:0][LANE_W-1:0] wide_value_s1;
  logic [BLOCKS-1:0][EXP_W-1:0] exponent_s1;
  special_t [BLOCKS-1:0] special_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      ctrl_s1 <= '{tag: psum.tag, kind: kind, count: count, int_mode: int_mode};
      split_s1 <= split;
      wide_value_s1 <= wide_value;
      exponent_s1 <= block_exponent;
      for (int block = 0; block < BLOCKS; block++) begin
        special_s1[block] <= block_special[block];
        special_s1[block].nan <= block_special[block].nan || scale_nan[block];
      end
    end
  end

  // stage two: the two column halves of a split row
  logic [LANE_W-1:0] pair_value_s1;
  special_t pair_special_s1;

  if (PAIRED) begin : g_pair
    logic [LANE_W-1:0] pair_value;

    jm_prefix_add #(
        .WIDTH(LANE_W)
    ) u_add (
        .a       (array_colred_pair_upper.value),
        .b       (array_colred_pair_lower.value),
        .carry_in(1'b0),
        .sum     (pair_value)
    );

    always_ff @(posedge clk) begin
      if (valid) begin
        pair_value_s1 <= pair_value;
        pair_special_s1 <= lane_special(
            array_colred_pair_upper.nan, array_colred_pair_upper.pinf, array_colred_pair_upper.ninf
        ) | lane_special(
            array_colred_pair_lower.nan, array_colred_pair_lower.pinf, array_colred_pair_lower.ninf
        );
      end
    end
  end else begin : g_no_pair
    assign pair_value_s1   = '0;
    assign pair_special_s1 = '0;
  end

  // the narrow FP4 blocks of the lower half
  if (LARGE) begin : g_narrow
    logic [BLOCKS-1:WIDE_BLOCKS][FP4_LANE_W-1:0] narrow_value_s1;
    logic [BLOCKS-1:WIDE_BLOCKS][FP4_LANE_W-1:0] narrow_value_s2;

    always_ff @(posedge clk) begin
      if (valid) begin
        narrow_value_s1[2] <= psum.lower.value[0+:FP4_LANE_W];
        narrow_value_s1[3] <= psum.lower.value[FP4_LANE_W+:FP4_LANE_W];
      end
      if (valid_s1) begin
        narrow_value_s2 <= narrow_value_s1;
      end
    end
  end

  logic [LANE_W-1:0] split_sum;

  jm_prefix_add #(
      .WIDTH(LANE_W)
  ) u_split_add (
      .a       (wide_value_s1[0]),
      .b       (pair_value_s1),
      .carry_in(1'b0),
      .sum     (split_sum)
  );

  logic valid_s2;
  ctrl_t ctrl_s2;
  logic [WIDE_BLOCKS-1:0][LANE_W-1:0] wide_value_s2;
  logic [BLOCKS-1:0][EXP_W-1:0] exponent_s2;
  special_t [BLOCKS-1:0] special_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      ctrl_s2 <= ctrl_s1;
      wide_value_s2 <= wide_value_s1;
      exponent_s2 <= exponent_s1;
      special_s2 <= special_s1;
      if (split_s1) begin
        wide_value_s2[0] <= split_sum;
        special_s2[0] <= special_s1[0] | pair_special_s1;
      end
    end
  end

  // stages three to seven: scale and round every block
  logic [BLOCKS-1:0][31:0] block_result_s7;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_round
    localparam int unsigned WIDTH = (block < WIDE_BLOCKS) ? LANE_W : FP4_LANE_W;

    logic [WIDTH-1:0] value_s2;

    if (block < WIDE_BLOCKS) begin : g_wide
      assign value_s2 = wide_value_s2[block];
    end else begin : g_lane
      assign value_s2 = g_narrow.narrow_value_s2[block];
    end

    jm_colred_round #(
        .WIDTH(WIDTH),
        .EXP_W(EXP_W)
    ) u_round (
        .clk        (clk),
        .rst_n      (rst_n),
        .valid_s2   (valid_s2 && !ctrl_s2.int_mode),
        .value_s2   (value_s2),
        .exponent_s2(exponent_s2[block]),
        .nan_s2     (special_s2[block].nan),
        .pinf_s2    (special_s2[block].pinf),
        .ninf_s2    (special_s2[block].ninf),
        .result_s7  (block_result_s7[block])
    );
  end

  // control and integer sums beside the rounding
  logic valid_q[ROUND_STAGES];
  ctrl_t ctrl_q[ROUND_STAGES];
  logic [31:0] int_sum_q[ROUND_STAGES];

  for (genvar stage = 0; stage < ROUND_STAGES; stage++) begin : g_delay
    logic valid_in;
    ctrl_t ctrl_in;
    logic [31:0] int_sum_in;

    if (stage == 0) begin : g_first
      assign valid_in = valid_s2;
      assign ctrl_in = ctrl_s2;
      assign int_sum_in = wide_value_s2[0][31:0];
    end else begin : g_next
      assign valid_in = valid_q[stage-1];
      assign ctrl_in = ctrl_q[stage-1];
      assign int_sum_in = int_sum_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= valid_in;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_in) begin
        ctrl_q[stage] <= ctrl_in;
      end
      if (valid_in && ctrl_in.int_mode) begin
        int_sum_q[stage] <= int_sum_in;
      end
    end
  end

  // output, zero when invalid and past the block count
  logic [BLOCKS_MAX-1:0][31:0] sums;

  always_comb begin
    sums = '0;
    if (ctrl_q[ROUND_STAGES-1].int_mode) begin
      sums[0] = int_sum_q[ROUND_STAGES-1];
    end else begin
      for (int block = 0; block < BLOCKS; block++) begin
        if (3'(block) < ctrl_q[ROUND_STAGES-1].count) begin
          sums[block] = block_result_s7[block];
        end
      end
    end
  end

  always_comb begin
    colred_acc_upd = '0;
    if (valid_q[ROUND_STAGES-1]) begin
      colred_acc_upd.valid = 1'b1;
      colred_acc_upd.tag = ctrl_q[ROUND_STAGES-1].tag;
      colred_acc_upd.kind = ctrl_q[ROUND_STAGES-1].kind;
      // concatenated because some parsers take a member named sum for the array method
      colred_acc_upd.blocks = {sums, ctrl_q[ROUND_STAGES-1].count};
    end
  end

endmodule
