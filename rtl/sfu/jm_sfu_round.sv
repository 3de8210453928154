module jm_sfu_round
  import jm_pkg::*;
  import jm_sfu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     in_valid,
    input sfu_tag_t in_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input sfu_vec_t in_vec,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        out_valid,
    output logic [31:0] out_result
);

  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [31:0] POSITIVE_INF = 32'h7F80_0000;
  localparam logic [31:0] NEGATIVE_INF = 32'hFF80_0000;
  localparam logic [31:0] POSITIVE_ONE = 32'h3F80_0000;
  localparam logic [31:0] NEGATIVE_ONE = 32'hBF80_0000;
  localparam logic [31:0] NEGATIVE_ZERO = 32'h8000_0000;

  typedef struct packed {
    sfu_tag_t tag;
    logic sign;
    logic signed [11:0] scale;
    logic [63:0] mantissa;
    logic [38:0] product_low;
    logic [37:0] product_high;
  } result_t;

  typedef struct packed {
    sfu_tag_t tag;
    logic sign;
    logic zero;
    logic signed [11:0] biased;
    logic [63:0] normal;
  } normal_t;

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  result_t result_d1;
  result_t result_s1;
  result_t result_d2;
  // the product halves are dead once summed
  /* verilator lint_off UNUSEDSIGNAL */
  result_t result_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  normal_t normal_d;
  normal_t normal_s3;
  logic [31:0] packed_d;

  function automatic logic [6:0] leading_zeros64(logic [63:0] value);
    leading_zeros64 = 7'd64;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) begin
        leading_zeros64 = 7'(63 - i);
      end
    end
  endfunction

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      valid_s3  <= valid_s2;
      out_valid <= valid_s3;
    end
  end

  // s1: mantissa and scale of the result, tanh complement, product partials
  always_comb begin
    logic signed [9:0] exponent;
    logic signed [10:0] complement_shift;
    logic signed [SFU_W-1:0] complement;
    logic [28:0] quotient;
    logic [23:0] significand;

    exponent = (in_tag.arg[30:23] == '0) ? -10'sd126 :
        $signed({2'b0, in_tag.arg[30:23]}) - 10'sd127;
    significand = {in_tag.arg[30:23] != '0, in_tag.arg[22:0]};
    quotient = 29'(in_vec.z >>> 16);
    complement_shift = -11'(in_tag.scale) - 11'sd1;
    if (complement_shift < 0) begin
      complement_shift = '0;
    end else if (complement_shift > 11'sd63) begin
      complement_shift = 11'sd63;
    end
    complement = SFU_ONE - (in_vec.z >>> 6'(complement_shift));

    result_d1 = '0;
    result_d1.tag = in_tag;
    result_d1.sign = in_tag.arg[31];
    result_d1.scale = 12'(in_tag.scale) - 12'sd44;
    result_d1.mantissa = 64'(in_vec.z);
    unique case (in_tag.fn)
      SFU_EXP: begin
        result_d1.sign = 1'b0;
        result_d1.mantissa = 64'(in_vec.y);
      end
      SFU_SIGMOID, SFU_RSQRT: begin
        result_d1.sign = 1'b0;
      end
      SFU_TANH: begin
        if (!in_tag.tanh_small) begin
          result_d1.mantissa = 64'(complement);
          result_d1.scale = -12'sd44;
        end
      end
      SFU_GELU, SFU_SILU: begin
        result_d1.scale = 12'(in_tag.scale) + 12'(exponent) - 12'sd51;
        result_d1.product_low = significand * quotient[14:0];
        result_d1.product_high = significand * quotient[28:15];
      end
      default: begin
      end
    endcase
  end

  // s2: x times the sigmoid for gelu and silu
  always_comb begin
    result_d2 = result_s1;
    if ((result_s1.tag.fn == SFU_GELU) || (result_s1.tag.fn == SFU_SILU)) begin
      result_d2.mantissa = 64'(result_s1.product_low) + (64'(result_s1.product_high) << 15);
    end
  end

  // s3: normalize
  always_comb begin
    logic [6:0] zeros;

    zeros = leading_zeros64(result_s2.mantissa);
    normal_d.tag = result_s2.tag;
    normal_d.sign = result_s2.sign;
    normal_d.zero = result_s2.mantissa == '0;
    normal_d.normal = result_s2.mantissa << zeros;
    normal_d.biased = result_s2.scale + 12'sd190 - $signed({5'b0, zeros});
  end

  // s4: denormalize, round to nearest even, special values
  always_comb begin
    logic [63:0] normal;
    logic [11:0] amount;
    logic signed [11:0] biased;
    logic sticky;
    logic [24:0] significand;
    logic [33:0] encoded;
    logic [31:0] computed;
    logic sign;
    logic [7:0] arg_biased;
    logic nan;
    logic infinite;
    logic zero;

    normal = normal_s3.normal;
    biased = normal_s3.biased;
    sticky = 1'b0;
    amount = '0;
    if (biased < 12'sd1) begin
      amount = 12'(12'sd1 - biased);
      if (amount >= 12'd64) begin
        sticky = normal != '0;
        normal = '0;
      end else begin
        sticky = (normal & ~({64{1'b1}} << amount)) != '0;
        normal = normal >> amount;
      end
      biased = 12'sd1;
    end
    significand = {1'b0, normal[63:40]};
    sticky = sticky || (normal[38:0] != '0);
    significand = significand + 25'(normal[39] && (sticky || normal[40]));
    encoded = (34'(biased - 12'sd1) << 23) + 34'(significand);
    if ((normal_s3.biased >= 12'sd255) || (encoded >= 34'(POSITIVE_INF))) begin
      encoded = 34'(POSITIVE_INF);
    end
    computed = normal_s3.zero ? {normal_s3.sign, 31'b0} : {normal_s3.sign, encoded[30:0]};

    sign = normal_s3.tag.arg[31];
    arg_biased = normal_s3.tag.arg[30:23];
    nan = (arg_biased == 8'hFF) && (normal_s3.tag.arg[22:0] != '0);
    infinite = (arg_biased == 8'hFF) && (normal_s3.tag.arg[22:0] == '0);
    zero = normal_s3.tag.arg[30:0] == '0;

    packed_d = computed;
    if (normal_s3.tag.fn == SFU_NONE) begin
      packed_d = normal_s3.tag.arg;
    end else if (nan) begin
      packed_d = CANONICAL_NAN;
    end else begin
      unique case (normal_s3.tag.fn)
        SFU_EXP: begin
          if (infinite) begin
            packed_d = sign ? '0 : POSITIVE_INF;
          end
        end
        SFU_TANH: begin
          if (arg_biased < 8'd115) begin
            packed_d = normal_s3.tag.arg;
          end else if (arg_biased >= 8'd131) begin
            packed_d = sign ? NEGATIVE_ONE : POSITIVE_ONE;
          end
        end
        SFU_SIGMOID: begin
          if (infinite) begin
            packed_d = sign ? '0 : POSITIVE_ONE;
          end
        end
        SFU_SILU: begin
          if (sign && (arg_biased >= 8'd134)) begin
            packed_d = NEGATIVE_ZERO;
          end else if (infinite) begin
            packed_d = POSITIVE_INF;
          end
        end
        SFU_GELU: begin
          if (sign && (arg_biased >= 8'd131)) begin
            packed_d = NEGATIVE_ZERO;
          end else if (infinite) begin
            packed_d = POSITIVE_INF;
          end
        end
        SFU_RECIP: begin
          if (zero) begin
            packed_d = sign ? NEGATIVE_INF : POSITIVE_INF;
          end else if (infinite) begin
            packed_d = sign ? NEGATIVE_ZERO : '0;
          end
        end
        SFU_RSQRT: begin
          if (zero) begin
            packed_d = sign ? NEGATIVE_INF : POSITIVE_INF;
          end else if (sign) begin
            packed_d = CANONICAL_NAN;
          end else if (infinite) begin
            packed_d = '0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      result_s1 <= result_d1;
    end
    if (valid_s1) begin
      result_s2 <= result_d2;
    end
    if (valid_s2) begin
      normal_s3 <= normal_d;
    end
    if (valid_s3) begin
      out_result <= packed_d;
    end
  end

endmodule
