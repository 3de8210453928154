module jm_fp32_mul (
    input logic clk,
    input logic rst_n,

    input logic        in_valid,
    input logic [31:0] in_a,
    input logic [31:0] in_b,

    output logic        out_valid,
    output logic [31:0] out_product
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned MAN_W = 23;
  localparam int unsigned SIG_W = MAN_W + 1;
  localparam int unsigned HALF_W = SIG_W / 2;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned PART_W = SIG_W + HALF_W;
  localparam int unsigned SCALE_W = EXP_W + 2;
  localparam int unsigned SHIFT_W = $clog2(PROD_W + 2);
  localparam int unsigned STAGES = 5;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic signed [SCALE_W-1:0] EXP_ONE = 1;
  localparam logic signed [SCALE_W-1:0] EXP_FLOOR = -10'sd48;
  localparam logic signed [SCALE_W-1:0] EXP_LIMIT = 255;

  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
    logic signed [SCALE_W-1:0] exponent;
  } flags_t;

  typedef struct packed {
    flags_t flags;
    logic [PART_W-1:0] low;
    logic [PART_W-1:0] high;
  } part_t;

  typedef struct packed {
    flags_t flags;
    logic [PROD_W-1:0] product;
  } prod_t;

  typedef struct packed {
    flags_t flags;
    logic [PROD_W-1:0] product;
    logic right;
    logic [SHIFT_W-1:0] shift;
    logic [SCALE_W-1:0] exponent;
  } plan_t;

  typedef struct packed {
    flags_t flags;
    logic [SCALE_W-1:0] exponent;
    logic [SIG_W-1:0] mantissa;
    logic guard;
    logic sticky;
  } norm_t;

  logic [STAGES:1] stage_valid;
  part_t part_d;
  part_t part_s1;
  prod_t prod_d;
  prod_t prod_s2;
  plan_t plan_d;
  plan_t plan_s3;
  norm_t norm_d;
  norm_t norm_s4;
  logic [SHIFT_W-1:0] product_zeros;
  logic [31:0] result_d;
  logic [31:0] result_s5;

  jm_valid_pipe #(
      .STAGES(STAGES)
  ) u_valid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .stage_valid(stage_valid)
  );

  // s1: classify, two partial products
  always_comb begin
    logic a_nan;
    logic b_nan;
    logic a_inf;
    logic b_inf;
    logic a_zero;
    logic b_zero;
    logic [SIG_W-1:0] a_sig;
    logic [SIG_W-1:0] b_sig;
    logic [EXP_W-1:0] a_exp;
    logic [EXP_W-1:0] b_exp;

    a_nan = (in_a[30:23] == EXP_MAX) && (in_a[22:0] != '0);
    b_nan = (in_b[30:23] == EXP_MAX) && (in_b[22:0] != '0);
    a_inf = (in_a[30:23] == EXP_MAX) && (in_a[22:0] == '0);
    b_inf = (in_b[30:23] == EXP_MAX) && (in_b[22:0] == '0);
    a_zero = (in_a[30:0] == '0);
    b_zero = (in_b[30:0] == '0);
    a_sig = {in_a[30:23] != '0, in_a[22:0]};
    b_sig = {in_b[30:23] != '0, in_b[22:0]};
    a_exp = (in_a[30:23] == '0) ? EXP_W'(1) : in_a[30:23];
    b_exp = (in_b[30:23] == '0) ? EXP_W'(1) : in_b[30:23];

    part_d.flags.sign = in_a[31] ^ in_b[31];
    part_d.flags.nan = a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    part_d.flags.infinite = a_inf || b_inf;
    part_d.flags.zero = a_zero || b_zero;
    part_d.flags.exponent = $signed({2'b00, a_exp}) + $signed({2'b00, b_exp}) - 10'sd126;
    part_d.low = PART_W'(a_sig) * PART_W'(b_sig[HALF_W-1:0]);
    part_d.high = PART_W'(a_sig) * PART_W'(b_sig[SIG_W-1:HALF_W]);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      part_s1 <= part_d;
    end
  end

  // s2: sum the partial products
  assign prod_d.flags   = part_s1.flags;
  assign prod_d.product = PROD_W'(part_s1.low) + (PROD_W'(part_s1.high) << HALF_W);

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      prod_s2 <= prod_d;
    end
  end

  // s3: normalizing shift and exponent, right shifts make subnormals
  jm_lzc #(
      .WIDTH  (PROD_W),
      .COUNT_W(SHIFT_W)
  ) u_lzc (
      .value(prod_s2.product),
      .zeros(product_zeros)
  );

  always_comb begin
    logic signed [SCALE_W-1:0] exponent;
    logic signed [SCALE_W-1:0] normal_exp;

    exponent = prod_s2.flags.exponent;
    normal_exp = exponent - $signed(SCALE_W'(product_zeros));

    plan_d.flags = prod_s2.flags;
    plan_d.product = prod_s2.product;
    if (normal_exp >= EXP_ONE) begin
      plan_d.right = 1'b0;
      plan_d.shift = product_zeros;
      plan_d.exponent = normal_exp;
    end else if (exponent >= EXP_ONE) begin
      plan_d.right = 1'b0;
      plan_d.shift = SHIFT_W'(exponent - EXP_ONE);
      plan_d.exponent = '0;
    end else begin
      plan_d.right = 1'b1;
      plan_d.shift = (exponent < EXP_FLOOR) ? SHIFT_W'(PROD_W + 1) : SHIFT_W'(EXP_ONE - exponent);
      plan_d.exponent = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      plan_s3 <= plan_d;
    end
  end

  // s4: shift, sticky of the bits below guard
  always_comb begin
    logic [PROD_W-1:0] shifted;
    logic lost;

    lost = 1'b0;
    if (plan_s3.right) begin
      if (plan_s3.shift > SHIFT_W'(PROD_W)) begin
        shifted = '0;
        lost = (plan_s3.product != '0);
      end else begin
        shifted = plan_s3.product >> plan_s3.shift;
        lost = ((plan_s3.product & ~({PROD_W{1'b1}} << plan_s3.shift)) != '0);
      end
    end else begin
      shifted = plan_s3.product << plan_s3.shift;
    end

    norm_d.flags = plan_s3.flags;
    norm_d.exponent = plan_s3.exponent;
    norm_d.mantissa = shifted[PROD_W-1-:SIG_W];
    norm_d.guard = shifted[SIG_W-1];
    norm_d.sticky = (shifted[SIG_W-2:0] != '0) || lost;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      norm_s4 <= norm_d;
    end
  end

  // s5: round to nearest even, the carry may reach the exponent
  always_comb begin
    logic [EXP_W+MAN_W:0] packed_value;
    logic round_up;

    round_up = norm_s4.guard && (norm_s4.sticky || norm_s4.mantissa[0]);
    packed_value = {1'b0, norm_s4.exponent[EXP_W-1:0], norm_s4.mantissa[MAN_W-1:0]}
        + (EXP_W + MAN_W + 1)'(round_up);

    if (norm_s4.flags.nan) begin
      result_d = CANONICAL_NAN;
    end else if (norm_s4.flags.infinite) begin
      result_d = {norm_s4.flags.sign, EXP_MAX, MAN_W'(0)};
    end else if (norm_s4.flags.zero) begin
      result_d = {norm_s4.flags.sign, 31'b0};
    end else if ($signed(
            norm_s4.exponent
        ) >= EXP_LIMIT || packed_value[EXP_W+MAN_W] ||
            (packed_value[EXP_W+MAN_W-1-:EXP_W] == EXP_MAX)) begin
      result_d = {norm_s4.flags.sign, EXP_MAX, MAN_W'(0)};
    end else begin
      result_d = {norm_s4.flags.sign, packed_value[EXP_W+MAN_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      result_s5 <= result_d;
    end
  end

  assign out_valid   = stage_valid[5];
  assign out_product = result_s5;

endmodule
