module jm_vpu_combine (
    input logic clk,
    input logic rst_n,

    input logic        in_valid,
    input logic        in_max,
    input logic [31:0] in_a,
    input logic [31:0] in_b,

    output logic        out_valid,
    output logic [31:0] out_value
);

  localparam int unsigned COMBINE_LAT = 5;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  logic [31:0] sum;
  logic [31:0] larger;
  logic [31:0] larger_late;
  logic max_late;
  /* verilator lint_off UNUSEDSIGNAL */
  logic sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_nan(logic [30:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != '0);
  endfunction

  // ordering key, so +0 sorts above -0
  function automatic logic [31:0] order_key(logic [31:0] value);
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  jm_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && !in_max),
      .in_int   (1'b0),
      .in_a     (in_a),
      .in_b     (in_b),
      .out_valid(sum_valid),
      .out_sum  (sum)
  );

  always_comb begin
    if (is_nan(in_a[30:0]) || is_nan(in_b[30:0])) begin
      larger = CANONICAL_NAN;
    end else if (order_key(in_a) >= order_key(in_b)) begin
      larger = in_a;
    end else begin
      larger = in_b;
    end
  end

  jm_vpu_delay #(
      .WIDTH(32),
      .DEPTH(COMBINE_LAT)
  ) u_max_delay (
      .clk     (clk),
      .in_data (larger),
      .out_data(larger_late)
  );

  jm_vpu_pipe #(
      .T    (logic [1:0]),
      .DEPTH(COMBINE_LAT)
  ) u_valid_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (1'b0),
      .in_data ({in_valid, in_max}),
      .out_data({out_valid, max_late})
  );

  assign out_value = max_late ? larger_late : sum;

endmodule
