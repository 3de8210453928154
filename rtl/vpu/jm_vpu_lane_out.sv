module jm_vpu_lane_out
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic               in_raw,
    input logic        [31:0] in_value,
    input logic        [31:0] in_recip,
    input jm_out_fmt_e        in_fmt,
    input logic               in_ovf_nan,

    output logic        out_fp_valid,
    output logic [31:0] out_fp,
    output logic        out_valid,
    output logic [31:0] out_code
);

  logic raw_late;
  logic [31:0] bypass;
  logic [31:0] product;
  jm_out_fmt_e fmt_late;
  logic ovf_nan_late;

  // normalize, a raw sum goes around the multiplier
  jm_fp32_mul u_normalize (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_a       (in_value),
      .in_b       (in_recip),
      .out_valid  (out_fp_valid),
      .out_product(product)
  );

  jm_vpu_delay #(
      .WIDTH(33 + $bits(jm_out_fmt_e) + 1),
      .DEPTH(FP32_MUL_LAT)
  ) u_bypass_delay (
      .clk     (clk),
      .in_data ({in_raw, in_value, in_fmt, in_ovf_nan}),
      .out_data({raw_late, bypass, fmt_late, ovf_nan_late})
  );

  assign out_fp = raw_late ? bypass : product;

  jm_vpu_cvt u_cvt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (out_fp_valid),
      .in_fmt    (fmt_late),
      .in_ovf_nan(ovf_nan_late),
      .in_value  (out_fp),
      .out_valid (out_valid),
      .out_code  (out_code)
  );

endmodule
