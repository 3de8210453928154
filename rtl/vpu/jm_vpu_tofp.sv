module jm_vpu_tofp
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 in_valid,
    input jm_pp_in_fmt_e        in_fmt,
    input logic          [31:0] in_value,

    output logic        out_valid,
    output logic [31:0] out_value
);

  localparam int unsigned ZERO_W = 6;

  typedef struct packed {
    logic integer_in;
    logic sign;
    logic [31:0] value;
  } magnitude_t;

  typedef struct packed {
    logic integer_in;
    logic sign;
    logic zero;
    logic [7:0] exponent;
    logic [31:0] value;
  } norm_t;

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  magnitude_t magnitude_d;
  magnitude_t magnitude_s1;
  norm_t norm_d;
  norm_t norm_s2;
  logic [31:0] result_d;
  logic [31:0] result_s3;

  function automatic logic [ZERO_W-1:0] leading_zeros(logic [31:0] value);
    leading_zeros = ZERO_W'(32);
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        leading_zeros = ZERO_W'(31 - i);
      end
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // s1: magnitude of a signed sum, fp inputs widened to fp32
  always_comb begin
    magnitude_d.integer_in = (in_fmt == PP_IN_INT32) || (in_fmt == PP_IN_UINT32);
    magnitude_d.sign = (in_fmt == PP_IN_INT32) && in_value[31];
    case (in_fmt)
      PP_IN_INT32: magnitude_d.value = in_value[31] ? -in_value : in_value;
      PP_IN_BF16: magnitude_d.value = {in_value[15:0], 16'b0};
      default: magnitude_d.value = in_value;
    endcase
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      magnitude_s1 <= magnitude_d;
    end
  end

  // s2: normalize
  always_comb begin
    logic [ZERO_W-1:0] zeros;

    zeros = leading_zeros(magnitude_s1.value);
    norm_d.integer_in = magnitude_s1.integer_in;
    norm_d.sign = magnitude_s1.sign;
    norm_d.zero = (magnitude_s1.value == '0);
    norm_d.exponent = 8'd158 - 8'(zeros);
    norm_d.value = magnitude_s1.integer_in ? magnitude_s1.value << zeros : magnitude_s1.value;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      norm_s2 <= norm_d;
    end
  end

  // s3: round the low eight bits to nearest even
  always_comb begin
    logic guard;
    logic sticky;
    logic [24:0] rounded;
    logic [30:0] packed_value;

    guard = norm_s2.value[7];
    sticky = (norm_s2.value[6:0] != '0);
    rounded = {1'b0, norm_s2.value[31:8]} + 25'(guard && (sticky || norm_s2.value[8]));
    packed_value = ({norm_s2.exponent, 23'b0} - {8'd1, 23'b0}) + 31'(rounded);
    if (!norm_s2.integer_in) begin
      result_d = norm_s2.value;
    end else if (norm_s2.zero) begin
      result_d = '0;
    end else begin
      result_d = {norm_s2.sign, packed_value};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      result_s3 <= result_d;
    end
  end

  assign out_valid = valid_s3;
  assign out_value = result_s3;

endmodule
