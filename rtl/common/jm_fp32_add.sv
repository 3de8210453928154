module jm_fp32_add (
    input logic clk,
    input logic rst_n,

    input logic        in_valid,
    input logic        in_int,
    input logic [31:0] in_a,
    input logic [31:0] in_b,

    output logic        out_valid,
    output logic [31:0] out_sum
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned MAN_W = 23;
  localparam int unsigned SIG_W = MAN_W + 1;
  localparam int unsigned EXT_W = SIG_W + 3;
  localparam int unsigned RND_W = SIG_W + 1;
  localparam int unsigned SHIFT_W = $clog2(EXT_W + 1);
  localparam int unsigned STAGES = 5;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  typedef struct packed {
    logic int_mode;
    logic sign;
    logic eff_sub;
    logic [EXP_W-1:0] exponent;
    logic [EXP_W-1:0] shift;
    logic [31:0] larger;
    logic [31:0] smaller;
    logic nan;
    logic infinite;
    logic infinite_sign;
  } swap_t;

  typedef struct packed {
    logic int_mode;
    logic sign;
    logic eff_sub;
    logic [EXP_W-1:0] exponent;
    logic [31:0] larger;
    logic [31:0] smaller;
    logic nan;
    logic infinite;
    logic infinite_sign;
  } align_t;

  typedef struct packed {
    logic int_mode;
    logic sign;
    logic eff_sub;
    logic [EXP_W-1:0] exponent;
    logic [31:0] total;
    logic nan;
    logic infinite;
    logic infinite_sign;
  } add_t;

  typedef struct packed {
    logic int_mode;
    logic sign;
    logic zero;
    logic [EXP_W:0] exponent;
    logic [31:0] value;
    logic nan;
    logic infinite;
    logic infinite_sign;
  } norm_t;

  logic [STAGES:1] stage_valid;
  swap_t swap_d;
  swap_t swap_s1;
  align_t align_d;
  align_t align_s2;
  add_t add_d;
  add_t add_s3;
  norm_t norm_d;
  norm_t norm_s4;
  logic [SHIFT_W-1:0] total_zeros;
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

  // s1: classify and order by magnitude
  always_comb begin
    logic a_nan;
    logic b_nan;
    logic a_inf;
    logic b_inf;
    logic a_larger;
    logic [31:0] larger;
    logic [30:0] smaller;
    logic [EXP_W-1:0] larger_exp;
    logic [EXP_W-1:0] smaller_exp;

    a_nan = (in_a[30:23] == EXP_MAX) && (in_a[22:0] != '0);
    b_nan = (in_b[30:23] == EXP_MAX) && (in_b[22:0] != '0);
    a_inf = (in_a[30:23] == EXP_MAX) && (in_a[22:0] == '0);
    b_inf = (in_b[30:23] == EXP_MAX) && (in_b[22:0] == '0);
    a_larger = in_a[30:0] >= in_b[30:0];
    larger = a_larger ? in_a : in_b;
    smaller = a_larger ? in_b[30:0] : in_a[30:0];
    larger_exp = (larger[30:23] == '0) ? EXP_W'(1) : larger[30:23];
    smaller_exp = (smaller[30:23] == '0) ? EXP_W'(1) : smaller[30:23];

    swap_d.int_mode = in_int;
    swap_d.sign = larger[31];
    swap_d.eff_sub = !in_int && (in_a[31] != in_b[31]);
    swap_d.exponent = larger_exp;
    swap_d.shift = larger_exp - smaller_exp;
    swap_d.larger = in_int ? in_a : {8'b0, larger[30:23] != '0, larger[22:0]};
    swap_d.smaller = in_int ? in_b : {8'b0, smaller[30:23] != '0, smaller[22:0]};
    swap_d.nan = !in_int && (a_nan || b_nan || (a_inf && b_inf && (in_a[31] != in_b[31])));
    swap_d.infinite = !in_int && (a_inf || b_inf);
    swap_d.infinite_sign = a_inf ? in_a[31] : in_b[31];
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      swap_s1 <= swap_d;
    end
  end

  // s2: align the smaller significand, guard, round and sticky below it
  always_comb begin
    logic [EXT_W-1:0] small_ext;
    logic [EXT_W-1:0] shifted;
    logic [EXT_W-1:0] lost_mask;
    logic sticky;

    small_ext = {swap_s1.smaller[SIG_W-1:0], 3'b000};
    lost_mask = '0;
    if (swap_s1.shift >= EXP_W'(EXT_W)) begin
      shifted = '0;
      sticky  = (small_ext != '0);
    end else begin
      shifted = small_ext >> swap_s1.shift;
      lost_mask = ~({EXT_W{1'b1}} << swap_s1.shift);
      sticky = ((small_ext & lost_mask) != '0);
    end

    align_d.int_mode = swap_s1.int_mode;
    align_d.sign = swap_s1.sign;
    align_d.eff_sub = swap_s1.eff_sub;
    align_d.exponent = swap_s1.exponent;
    align_d.larger = swap_s1.int_mode ? swap_s1.larger : {5'b0, swap_s1.larger[SIG_W-1:0], 3'b000};
    align_d.smaller = swap_s1.int_mode ? swap_s1.smaller : {5'b0, shifted[EXT_W-1:1], shifted[0] | sticky};
    align_d.nan = swap_s1.nan;
    align_d.infinite = swap_s1.infinite;
    align_d.infinite_sign = swap_s1.infinite_sign;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      align_s2 <= align_d;
    end
  end

  // s3: add or subtract, the larger magnitude is on the left
  always_comb begin
    add_d.int_mode = align_s2.int_mode;
    add_d.sign = align_s2.sign;
    add_d.eff_sub = align_s2.eff_sub;
    add_d.exponent = align_s2.exponent;
    add_d.total = align_s2.eff_sub ? align_s2.larger - align_s2.smaller : align_s2.larger + align_s2.smaller;
    add_d.nan = align_s2.nan;
    add_d.infinite = align_s2.infinite;
    add_d.infinite_sign = align_s2.infinite_sign;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      add_s3 <= add_d;
    end
  end

  // s4: normalize, never below the smallest normal exponent
  jm_lzc #(
      .WIDTH  (EXT_W),
      .COUNT_W(SHIFT_W)
  ) u_lzc (
      .value(add_s3.total[EXT_W-1:0]),
      .zeros(total_zeros)
  );

  always_comb begin
    logic [EXP_W-1:0] limit;
    logic [EXP_W-1:0] shift;
    logic [EXT_W-1:0] norm;
    logic [  EXP_W:0] exponent;

    limit = add_s3.exponent - EXP_W'(1);
    shift = (EXP_W'(total_zeros) > limit) ? limit : EXP_W'(total_zeros);
    if (add_s3.total[EXT_W]) begin
      norm = {add_s3.total[EXT_W:2], add_s3.total[1] | add_s3.total[0]};
      exponent = {1'b0, add_s3.exponent} + 1'b1;
    end else begin
      norm = add_s3.total[EXT_W-1:0] << shift;
      exponent = {1'b0, add_s3.exponent} - {1'b0, shift};
    end

    norm_d.int_mode = add_s3.int_mode;
    norm_d.sign = add_s3.sign;
    norm_d.zero = (add_s3.total[EXT_W:0] == '0);
    norm_d.exponent = exponent;
    norm_d.value = add_s3.int_mode ? add_s3.total : {5'b0, norm};
    norm_d.nan = add_s3.nan;
    norm_d.infinite = add_s3.infinite;
    norm_d.infinite_sign = add_s3.infinite_sign;
    // exact cancellation gives +0 under round-to-nearest
    if (add_s3.eff_sub && norm_d.zero) begin
      norm_d.sign = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      norm_s4 <= norm_d;
    end
  end

  // s5: round to nearest even and pack
  always_comb begin
    logic [SIG_W-1:0] mantissa;
    logic guard;
    logic rest;
    logic [SIG_W:0] rounded;
    logic [SIG_W-1:0] final_mantissa;
    logic [EXP_W:0] final_exp;

    mantissa = norm_s4.value[EXT_W-1:3];
    guard = norm_s4.value[2];
    rest = norm_s4.value[1] | norm_s4.value[0];
    rounded = {1'b0, mantissa} + RND_W'(guard && (rest || mantissa[0]));
    if (rounded[SIG_W]) begin
      final_mantissa = rounded[SIG_W:1];
      final_exp = norm_s4.exponent + 1'b1;
    end else begin
      final_mantissa = rounded[SIG_W-1:0];
      final_exp = norm_s4.exponent;
    end

    if (norm_s4.int_mode) begin
      result_d = norm_s4.value;
    end else if (norm_s4.nan) begin
      result_d = CANONICAL_NAN;
    end else if (norm_s4.infinite) begin
      result_d = {norm_s4.infinite_sign, EXP_MAX, MAN_W'(0)};
    end else if (norm_s4.zero) begin
      result_d = {norm_s4.sign, 31'b0};
    end else if (final_exp >= {1'b0, EXP_MAX}) begin
      result_d = {norm_s4.sign, EXP_MAX, MAN_W'(0)};
    end else if (!final_mantissa[SIG_W-1]) begin
      result_d = {norm_s4.sign, EXP_W'(0), final_mantissa[MAN_W-1:0]};
    end else begin
      result_d = {norm_s4.sign, final_exp[EXP_W-1:0], final_mantissa[MAN_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      result_s5 <= result_d;
    end
  end

  assign out_valid = stage_valid[5];
  assign out_sum   = result_s5;

endmodule
