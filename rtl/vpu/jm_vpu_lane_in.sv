module jm_vpu_lane_in
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 in_valid,
    input logic                 in_raw,
    input jm_pp_in_fmt_e        in_fmt,
    input logic          [31:0] in_value,
    input logic          [31:0] in_scale,
    input logic          [31:0] in_bias,
    input logic          [31:0] in_offset,

    output logic        out_valid,
    output logic [31:0] out_value
);

  localparam int unsigned TOFP_LAT = 3;
  localparam int unsigned ADD_LAT = 5;

  logic fp_valid;
  logic [31:0] fp_value;
  logic [31:0] scale_late;
  logic [31:0] bias_late;
  logic [31:0] offset_late;
  logic raw_at_mul;
  logic raw_at_bias;
  logic raw_at_offset;
  logic raw_after_mul;
  logic [31:0] fp_bypass;
  logic scaled_valid;
  logic [31:0] product;
  logic [31:0] scaled;
  logic biased_valid;
  logic [31:0] biased;

  jm_vpu_tofp u_tofp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_fmt   (in_fmt),
      .in_value (in_value),
      .out_valid(fp_valid),
      .out_value(fp_value)
  );

  // operands meet their stage
  jm_vpu_delay #(
      .WIDTH(33),
      .DEPTH(TOFP_LAT)
  ) u_scale_delay (
      .clk     (clk),
      .in_data ({in_raw, in_scale}),
      .out_data({raw_at_mul, scale_late})
  );

  jm_vpu_delay #(
      .WIDTH(33),
      .DEPTH(TOFP_LAT + FP32_MUL_LAT)
  ) u_bias_delay (
      .clk     (clk),
      .in_data ({in_raw, in_bias}),
      .out_data({raw_at_bias, bias_late})
  );

  jm_vpu_delay #(
      .WIDTH(33),
      .DEPTH(TOFP_LAT + FP32_MUL_LAT + ADD_LAT)
  ) u_offset_delay (
      .clk     (clk),
      .in_data ({in_raw, in_offset}),
      .out_data({raw_at_offset, offset_late})
  );

  // channel scale, a raw sum goes around the multiplier
  jm_fp32_mul u_scale (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fp_valid),
      .in_a       (fp_value),
      .in_b       (scale_late),
      .out_valid  (scaled_valid),
      .out_product(product)
  );

  jm_vpu_delay #(
      .WIDTH(33),
      .DEPTH(FP32_MUL_LAT)
  ) u_bypass_delay (
      .clk     (clk),
      .in_data ({raw_at_mul, fp_value}),
      .out_data({raw_after_mul, fp_bypass})
  );

  assign scaled = raw_after_mul ? fp_bypass : product;

  // bias, then the row value offset, a raw sum adds integer zero
  jm_fp32_add u_bias (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scaled_valid),
      .in_int   (raw_at_bias),
      .in_a     (scaled),
      .in_b     (raw_at_bias ? 32'd0 : bias_late),
      .out_valid(biased_valid),
      .out_sum  (biased)
  );

  jm_fp32_add u_offset (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (biased_valid),
      .in_int   (raw_at_offset),
      .in_a     (biased),
      .in_b     (raw_at_offset ? 32'd0 : offset_late),
      .out_valid(out_valid),
      .out_sum  (out_value)
  );

endmodule
