module tb_cvt;

  import jm_pkg::*;

  localparam int unsigned VECTORS = 2000000;
  localparam int unsigned SEED = 32'h5EED_0C33;
  localparam int unsigned LATENCY = 7;

  import "DPI-C" function int unsigned jm_ref_convert(
    input int unsigned in_fmt,
    input int unsigned out_fmt,
    input int unsigned ovf_nan,
    input int unsigned raw
  );

  logic clk;
  // reset starts high, so that its assertion at time 0 is an edge for the asynchronous flops
  logic rst_n = 1'b1;
  logic in_valid;
  jm_pp_in_fmt_e in_fmt;
  jm_out_fmt_e out_fmt;
  logic ovf_nan;
  logic [31:0] in_value;
  logic mid_valid;
  logic [31:0] mid_value;
  jm_out_fmt_e mid_fmt;
  logic mid_ovf_nan;
  logic out_valid;
  logic [31:0] out_code;

  typedef struct {
    logic [31:0] expected;
    logic [31:0] raw;
    int unsigned in_fmt;
    int unsigned out_fmt;
    int unsigned ovf_nan;
    int unsigned cycle;
  } expect_t;

  expect_t expect_q[$];
  jm_out_fmt_e fmt_q[$];
  logic ovf_q[$];
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned cycle;

  jm_vpu_tofp u_tofp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_fmt   (in_fmt),
      .in_value (in_value),
      .out_valid(mid_valid),
      .out_value(mid_value)
  );

  jm_vpu_cvt u_cvt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mid_valid),
      .in_fmt    (mid_fmt),
      .in_ovf_nan(mid_ovf_nan),
      .in_value  (mid_value),
      .out_valid (out_valid),
      .out_code  (out_code)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // output settings follow the value through the first stage
  always_comb begin
    mid_fmt = (fmt_q.size() > 0) ? fmt_q[0] : OUT_INT32;
    mid_ovf_nan = (ovf_q.size() > 0) ? ovf_q[0] : 1'b0;
  end

  function automatic logic [31:0] random_value(jm_out_fmt_e fmt);
    logic [31:0] value;
    int unsigned pick;
    value = $urandom();
    pick  = $urandom_range(0, 15);
    case (pick)
      0: value = {value[31], 8'hFF, (value[2] ? 23'b0 : value[22:0])};
      1: value = {value[31], 31'b0};
      2: value = {value[31], 8'h00, value[22:0]};
      3: value = {value[31], 8'd127 + 8'($urandom_range(0, 20)) - 8'd10, value[22:0]};
      4, 5: begin
        case (fmt)
          OUT_E4M3: value = {value[31], 8'd127 + 8'($urandom_range(0, 18)) - 8'd10, value[22:0]};
          OUT_E5M2: value = {value[31], 8'd127 + 8'($urandom_range(0, 34)) - 8'd18, value[22:0]};
          OUT_INT8: value = {value[31], 8'd127 + 8'($urandom_range(0, 10)) - 8'd3, value[22:0]};
          default:  value = {value[31], 8'd254 - 8'($urandom_range(0, 3)), value[22:0]};
        endcase
      end
      6: value = {value[31], value[30:23], value[22:20], 20'h80000};
      7: value = {value[31], value[30:23], value[22:16], 16'h8000};
      8: value = {value[31], value[30:23], value[22:21], 21'h100000};
      9: value = {value[31], 8'd127 + 8'($urandom_range(0, 8)), value[22:15], 15'h4000};
      10: value = value >> $urandom_range(0, 31);
      11: value = {value[31], 8'($urandom_range(96, 122)), value[22:0]};
      default: ;
    endcase
    return value;
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (mid_valid) begin
      void'(fmt_q.pop_front());
      void'(ovf_q.pop_front());
    end
    if (out_valid) begin
      expect_t entry;
      entry = expect_q.pop_front();
      if (out_code !== entry.expected || cycle - entry.cycle != LATENCY) begin
        if (errors < 20) begin
          $display("ERROR in %0d out %0d ovf_nan %0d value %08h got %08h expected %08h",
                   entry.in_fmt, entry.out_fmt, entry.ovf_nan, entry.raw, out_code, entry.expected);
        end
        errors++;
      end
      checked++;
    end
    if (in_valid && rst_n) begin
      expect_q.push_back('{jm_ref_convert(in_fmt, out_fmt, ovf_nan, in_value), in_value, in_fmt,
                         out_fmt, ovf_nan, cycle});
      fmt_q.push_back(out_fmt);
      ovf_q.push_back(ovf_nan);
    end
  end

  initial begin
    $display("tb_cvt seed %0d vectors %0d", SEED, VECTORS);
    void'($urandom(SEED));
    cycle = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_fmt = PP_IN_FP32;
    out_fmt = OUT_FP32;
    ovf_nan = 1'b0;
    in_value = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned i = 0; i < VECTORS; i++) begin
      jm_out_fmt_e   fmt;
      jm_pp_in_fmt_e kind;
      @(posedge clk);
      fmt  = jm_out_fmt_e'($urandom_range(0, 5));
      kind = jm_pp_in_fmt_e'($urandom_range(0, 3));
      // raw sums bypass the conversion to fp32
      if (fmt == OUT_INT32) kind = PP_IN_FP32;
      in_valid <= ($urandom_range(0, 7) != 0);
      in_fmt   <= kind;
      out_fmt  <= fmt;
      ovf_nan  <= 1'($urandom_range(0, 1));
      in_value <= (kind == PP_IN_BF16) ? {16'b0, random_value(fmt) >> 16} : random_value(fmt);
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (12) @(posedge clk);
    if (errors == 0 && expect_q.size() == 0 && checked > VECTORS / 2) begin
      $display("tb_cvt checked %0d PASSED", checked);
    end else begin
      $display("ERROR tb_cvt checked %0d errors %0d left %0d", checked, errors, expect_q.size());
      $fatal(1);
    end
    $finish;
  end

endmodule
