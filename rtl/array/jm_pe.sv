module jm_pe
  import jm_pkg::*;
  import jm_array_pkg::*;
#(
    parameter int unsigned FP4_LANE = 0
) (
    input logic clk,
    input logic rst_n,

    input  jm_pe_act_t left_pe_act,
    output jm_pe_act_t pe_right_act_q,

    input logic             array_pe_wt_valid,
    input logic             array_pe_wt_bank,
    input jm_in_fmt_e       array_pe_wt_fmt,
    input logic       [7:0] array_pe_wt_data,

    input  jm_lane_t prev_pe_psum,
    output jm_lane_t pe_next_psum_s2
);

  localparam int unsigned FP4_LSB = FP4_LANE * FP4_LANE_W;
  localparam int unsigned PRODUCT_W = 16;
  localparam int unsigned FP4_PRODUCT_W = 8;
  localparam int unsigned FP4_SUM_W = FP4_PRODUCT_W + 2;

  // weight banks
  logic [7:0] wt_data_q[2];
  jm_in_fmt_e wt_fmt_q[2];

  always_ff @(posedge clk) begin
    if (array_pe_wt_valid) begin
      wt_data_q[array_pe_wt_bank] <= array_pe_wt_data;
      wt_fmt_q[array_pe_wt_bank]  <= array_pe_wt_fmt;
    end
  end

  // activation to the right
  localparam int unsigned ACT_PAYLOAD_W = $bits(jm_pe_act_t) - 1;

  logic act_valid_q;
  logic [ACT_PAYLOAD_W-1:0] act_payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q <= 1'b0;
    end else begin
      act_valid_q <= left_pe_act.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (left_pe_act.valid) begin
      act_payload_q <= left_pe_act[ACT_PAYLOAD_W-1:0];
    end
  end

  // valid is the top field
  assign pe_right_act_q = {act_valid_q, act_payload_q};

  // stage one: decode
  logic [7:0] wt_data;
  jm_in_fmt_e wt_fmt;
  logic fp4_mode;
  jm_pe_operand_t act_operand;
  jm_pe_operand_t wt_operand;
  jm_pe_fp4_t [1:0] act_fp4;
  jm_pe_fp4_t [1:0] wt_fp4;

  assign wt_data  = wt_data_q[left_pe_act.bank];
  assign wt_fmt   = wt_fmt_q[left_pe_act.bank];
  assign fp4_mode = (left_pe_act.a_fmt == FMT_E2M1) && (wt_fmt == FMT_E2M1);

  jm_pe_decode u_act_decode (
      .fmt    (left_pe_act.a_fmt),
      .data   (left_pe_act.data),
      .operand(act_operand)
  );

  jm_pe_decode u_wt_decode (
      .fmt    (wt_fmt),
      .data   (wt_data),
      .operand(wt_operand)
  );

  for (genvar half = 0; half < 2; half++) begin : g_fp4
    jm_pe_decode_fp4 u_act_decode_fp4 (
        .nibble (left_pe_act.data[4*half+:4]),
        .operand(act_fp4[half])
    );

    jm_pe_decode_fp4 u_wt_decode_fp4 (
        .nibble (wt_data[4*half+:4]),
        .operand(wt_fp4[half])
    );
  end

  // stage one: multiply and align
  logic [PRODUCT_W-1:0] magnitude;
  logic [5:0] shift;
  logic [LANE_W-1:0] aligned;
  logic sign;
  logic nan;
  logic infinite;
  logic special;
  logic [LANE_W-1:0] product;
  logic [1:0][FP4_SUM_W-1:0] fp4_term;

  assign magnitude = act_operand.sig * wt_operand.sig;
  assign shift = {1'b0, act_operand.shift} + {1'b0, wt_operand.shift};
  assign aligned = LANE_W'(magnitude) << shift;
  assign sign = act_operand.sign ^ wt_operand.sign;
  assign nan = act_operand.nan || wt_operand.nan
             || (act_operand.infinite && (wt_operand.sig == '0))
             || (wt_operand.infinite && (act_operand.sig == '0));
  assign infinite = !nan && (act_operand.infinite || wt_operand.infinite);
  assign special = nan || infinite;

  // a negative product is kept inverted here and completed by the carry-in of stage two
  always_comb begin
    if (special) begin
      product = '0;
    end else if (sign) begin
      product = ~aligned;
    end else begin
      product = aligned;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_fp4_term
    logic [FP4_PRODUCT_W-1:0] fp4_magnitude;

    assign fp4_magnitude = FP4_PRODUCT_W'(act_fp4[half].sig * wt_fp4[half].sig)
        << (3'(act_fp4[half].shift) + 3'(wt_fp4[half].shift));
    assign fp4_term[half] = (act_fp4[half].sign ^ wt_fp4[half].sign) ?
        -FP4_SUM_W'(fp4_magnitude) : FP4_SUM_W'(fp4_magnitude);
  end

  // stage one register
  logic valid_s1;
  logic fp4_s1;
  logic negative_s1;
  logic nan_s1;
  logic pinf_s1;
  logic ninf_s1;
  logic [LANE_W-1:0] product_s1;
  logic [FP4_LANE_W-1:0] fp4_sum_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= left_pe_act.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (left_pe_act.valid) begin
      fp4_s1 <= fp4_mode;
      negative_s1 <= sign && !special;
      nan_s1 <= !fp4_mode && nan;
      pinf_s1 <= !fp4_mode && infinite && !sign;
      ninf_s1 <= !fp4_mode && infinite && sign;
      product_s1 <= product;
      fp4_sum_s1 <= FP4_LANE_W'($signed(fp4_term[0]) + $signed(fp4_term[1]));
    end
  end

  // stage two: add into the partial sum, at FP4 into this row's lane only
  logic [LANE_W-1:0] lane_sum;
  jm_lane_t psum;

  jm_prefix_add #(
      .WIDTH(LANE_W)
  ) u_add (
      .a       (prev_pe_psum.value),
      .b       (product_s1),
      .carry_in(negative_s1),
      .sum     (lane_sum)
  );

  always_comb begin
    psum = prev_pe_psum;
    if (valid_s1) begin
      if (fp4_s1) begin
        psum.value[FP4_LSB+:FP4_LANE_W] = prev_pe_psum.value[FP4_LSB+:FP4_LANE_W] + fp4_sum_s1;
      end else begin
        psum.value = lane_sum;
        psum.nan   = prev_pe_psum.nan || nan_s1;
        psum.pinf  = prev_pe_psum.pinf || pinf_s1;
        psum.ninf  = prev_pe_psum.ninf || ninf_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pe_next_psum_s2 <= psum;
  end

endmodule
