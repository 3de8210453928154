module jm_colred_round
  import jm_pkg::*;
#(
    parameter int unsigned WIDTH = LANE_W,
    parameter int unsigned EXP_W = 10
) (
    input logic clk,
    input logic rst_n,

    input logic                    valid_s2,
    input logic        [WIDTH-1:0] value_s2,
    input logic signed [EXP_W-1:0] exponent_s2,
    input logic                    nan_s2,
    input logic                    pinf_s2,
    input logic                    ninf_s2,

    output logic [31:0] result_s7
);

  localparam int unsigned LZC_W = 2 ** $clog2(WIDTH);
  localparam int unsigned COUNT_W = $clog2(LZC_W);
  localparam int unsigned NORM_W = (WIDTH > 26) ? WIDTH : 26;
  localparam int unsigned SHIFT_W = $clog2(NORM_W + 1);
  localparam int unsigned BIASED_W = 12;
  localparam int unsigned MAN_W = 23;

  localparam logic signed [BIASED_W-1:0] EXP_MAX = 255;
  localparam logic signed [BIASED_W-1:0] SHIFT_MIN = -$signed(BIASED_W'(NORM_W - 1));

  localparam logic [31:0] QNAN = 32'h7FC0_0000;
  localparam logic [31:0] PINF = 32'h7F80_0000;
  localparam logic [31:0] NINF = 32'hFF80_0000;

  typedef struct packed {
    logic nan;
    logic pinf;
    logic ninf;
  } special_t;

  // stage three: magnitude
  logic [WIDTH-1:0] magnitude;

  jm_prefix_add #(
      .WIDTH(WIDTH)
  ) u_negate (
      .a       (value_s2 ^ {WIDTH{value_s2[WIDTH-1]}}),
      .b       ('0),
      .carry_in(value_s2[WIDTH-1]),
      .sum     (magnitude)
  );

  logic valid_s3;
  logic sign_s3;
  logic [WIDTH-1:0] magnitude_s3;
  logic signed [EXP_W-1:0] exponent_s3;
  special_t special_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      sign_s3 <= value_s2[WIDTH-1];
      magnitude_s3 <= magnitude;
      exponent_s3 <= exponent_s2;
      special_s3 <= '{nan: nan_s2, pinf: pinf_s2, ninf: ninf_s2};
    end
  end

  // stage four: leading zeros
  logic [LZC_W-1:0] lzc_bits;
  logic [COUNT_W-1:0] lead_zeros;
  logic zero;

  if (LZC_W > WIDTH) begin : g_pad
    assign lzc_bits = {magnitude_s3, {(LZC_W - WIDTH) {1'b0}}};
  end else begin : g_no_pad
    assign lzc_bits = magnitude_s3;
  end

  jm_colred_lzc #(
      .WIDTH(LZC_W)
  ) u_lzc (
      .bits (lzc_bits),
      .count(lead_zeros),
      .zero (zero)
  );

  logic valid_s4;
  logic sign_s4;
  logic zero_s4;
  logic [WIDTH-1:0] magnitude_s4;
  logic [COUNT_W-1:0] lead_zeros_s4;
  logic signed [EXP_W-1:0] exponent_s4;
  special_t special_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      sign_s4 <= sign_s3;
      zero_s4 <= zero;
      magnitude_s4 <= magnitude_s3;
      lead_zeros_s4 <= lead_zeros;
      exponent_s4 <= exponent_s3;
      special_s4 <= special_s3;
    end
  end

  // stage five: normalize so that the leading one sits in the top bit
  logic signed [BIASED_W-1:0] biased;
  logic [SHIFT_W-1:0] denorm_shift;
  logic overflow;
  logic [7:0] exp_field;

  // the subnormal shift is clamped here, beside the normalizing shift, so that stage six
  // holds only the right shift and the sticky reduction
  always_comb begin
    biased = BIASED_W'(WIDTH - 1 + 127) + BIASED_W'(exponent_s4) - BIASED_W'(lead_zeros_s4);
    overflow = (biased >= EXP_MAX);
    denorm_shift = '0;
    exp_field = biased[7:0];
    if (biased <= 0) begin
      exp_field = '0;
      if (biased < SHIFT_MIN) begin
        denorm_shift = SHIFT_W'(NORM_W);
      end else begin
        denorm_shift = SHIFT_W'(BIASED_W'(1) - biased);
      end
    end
  end

  logic valid_s5;
  logic sign_s5;
  logic zero_s5;
  logic [WIDTH-1:0] norm_s5;
  logic [SHIFT_W-1:0] denorm_shift_s5;
  logic overflow_s5;
  logic [7:0] exp_field_s5;
  special_t special_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      sign_s5 <= sign_s4;
      zero_s5 <= zero_s4;
      norm_s5 <= magnitude_s4 << lead_zeros_s4;
      denorm_shift_s5 <= denorm_shift;
      overflow_s5 <= overflow;
      exp_field_s5 <= exp_field;
      special_s5 <= special_s4;
    end
  end

  // stage six: shift right into the subnormal range and collect the sticky bit
  logic [NORM_W-1:0] norm_wide;
  logic [NORM_W-1:0] shifted;
  logic lost;

  if (NORM_W > WIDTH) begin : g_widen
    assign norm_wide = {norm_s5, {(NORM_W - WIDTH) {1'b0}}};
  end else begin : g_same
    assign norm_wide = norm_s5;
  end

  assign shifted = norm_wide >> denorm_shift_s5;
  assign lost = |(norm_wide & ~({NORM_W{1'b1}} << denorm_shift_s5));

  logic valid_s6;
  logic sign_s6;
  logic zero_s6;
  logic overflow_s6;
  logic [7:0] exp_s6;
  logic [MAN_W-1:0] mantissa_s6;
  logic guard_s6;
  logic sticky_s6;
  special_t special_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      sign_s6 <= sign_s5;
      zero_s6 <= zero_s5;
      overflow_s6 <= overflow_s5;
      exp_s6 <= exp_field_s5;
      mantissa_s6 <= shifted[NORM_W-2-:MAN_W];
      guard_s6 <= shifted[NORM_W-2-MAN_W];
      sticky_s6 <= lost || (|shifted[NORM_W-3-MAN_W:0]);
      special_s6 <= special_s5;
    end
  end

  // stage seven: round to nearest even, a carry out of the mantissa steps the exponent
  logic round_up;
  logic [30:0] rounded;
  logic [31:0] result;

  assign round_up = guard_s6 && (sticky_s6 || mantissa_s6[0]);
  assign rounded  = {exp_s6, mantissa_s6} + 31'(round_up);

  always_comb begin
    if (special_s6.nan || (special_s6.pinf && special_s6.ninf)) begin
      result = QNAN;
    end else if (special_s6.pinf) begin
      result = PINF;
    end else if (special_s6.ninf) begin
      result = NINF;
    end else if (zero_s6) begin
      result = '0;
    end else if (overflow_s6) begin
      result = sign_s6 ? NINF : PINF;
    end else begin
      result = {sign_s6, rounded};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      result_s7 <= result;
    end
  end

endmodule
