module jm_vpu_cvt
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input jm_out_fmt_e        in_fmt,
    input logic               in_ovf_nan,
    input logic        [31:0] in_value,

    output logic        out_valid,
    output logic [31:0] out_code
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SHIFT_CAP = 26;
  localparam int unsigned TE_W = 10;

  typedef struct packed {
    jm_out_fmt_e fmt;
    logic ovf_nan;
    logic sign;
    logic nan;
    logic infinite;
    logic [31:0] raw;
    logic [SIG_W-1:0] sig;
    logic signed [TE_W-1:0] exponent;
    logic [SHIFT_W-1:0] shift;
  } plan_t;

  typedef struct packed {
    jm_out_fmt_e fmt;
    logic ovf_nan;
    logic sign;
    logic nan;
    logic infinite;
    logic [31:0] raw;
    logic signed [TE_W-1:0] exponent;
    logic [SIG_W-1:0] kept;
    logic guard;
    logic sticky;
  } shift_t;

  typedef struct packed {
    jm_out_fmt_e fmt;
    logic ovf_nan;
    logic sign;
    logic nan;
    logic infinite;
    logic [31:0] raw;
    logic signed [TE_W-1:0] exponent;
    logic [SIG_W:0] rounded;
  } round_t;

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  plan_t plan_d;
  plan_t plan_s1;
  shift_t shift_d;
  shift_t shift_s2;
  round_t round_d;
  round_t round_s3;
  logic [31:0] code_d;
  logic [31:0] code_s4;

  function automatic int unsigned man_bits(jm_out_fmt_e fmt);
    case (fmt)
      OUT_BF16: return 7;
      OUT_E4M3: return 3;
      OUT_E5M2: return 2;
      default:  return 23;
    endcase
  endfunction

  function automatic int unsigned exp_bias(jm_out_fmt_e fmt);
    case (fmt)
      OUT_E4M3: return 7;
      OUT_E5M2: return 15;
      default:  return 127;
    endcase
  endfunction

  // largest finite and nan codes, sign excluded
  function automatic logic [30:0] max_code(jm_out_fmt_e fmt);
    case (fmt)
      OUT_BF16: return 31'h7F7F;
      OUT_E4M3: return 31'h7E;
      OUT_E5M2: return 31'h7B;
      OUT_INT8: return 31'h7F;
      default:  return 31'h7F7F_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] nan_code(jm_out_fmt_e fmt, logic ovf_nan);
    case (fmt)
      OUT_BF16: return 32'h7FC0;
      OUT_E4M3: return 32'h7F;
      OUT_E5M2: return 32'h7E;
      OUT_INT8: return ovf_nan ? 32'h80 : 32'h00;
      default:  return 32'h7FC0_0000;
    endcase
  endfunction

  function automatic int unsigned code_bits(jm_out_fmt_e fmt);
    case (fmt)
      OUT_BF16: return 16;
      OUT_E4M3, OUT_E5M2, OUT_INT8: return 8;
      default: return 32;
    endcase
  endfunction

  // overflow result of a sign, infinity where the format has one
  function automatic logic [31:0] overflow_code(jm_out_fmt_e fmt, logic ovf_nan, logic sign);
    logic [31:0] code;
    if (!ovf_nan) begin
      code = 32'(max_code(fmt));
      if (fmt == OUT_INT8) begin
        code = sign ? 32'h80 : 32'h7F;
      end else begin
        code[code_bits(fmt)-1] = sign;
      end
    end else begin
      case (fmt)
        OUT_E4M3: code = 32'h7F;
        OUT_INT8: code = 32'h80;
        default: begin
          code = 32'(max_code(fmt)) + 32'd1;
          code[code_bits(fmt)-1] = sign;
        end
      endcase
    end
    return code;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // s1: classify, target exponent and rounding position
  always_comb begin
    logic signed [TE_W-1:0] unbiased;
    logic signed [TE_W-1:0] target;
    logic signed [TE_W-1:0] shift;

    unbiased = (in_value[30:23] == '0) ? -10'sd126 : $signed({2'b00, in_value[30:23]}) - 10'sd127;
    target   = unbiased + $signed(TE_W'(exp_bias(in_fmt)));
    if (in_fmt == OUT_INT8) begin
      shift = 10'sd23 - unbiased;
    end else if (target >= 10'sd1) begin
      shift = $signed(TE_W'(23 - man_bits(in_fmt)));
    end else begin
      shift = $signed(TE_W'(23 - man_bits(in_fmt))) + 10'sd1 - target;
    end

    plan_d.fmt = in_fmt;
    plan_d.ovf_nan = in_ovf_nan;
    plan_d.sign = in_value[31];
    plan_d.nan = (in_value[30:23] == 8'hFF) && (in_value[22:0] != '0);
    plan_d.infinite = (in_value[30:23] == 8'hFF) && (in_value[22:0] == '0);
    plan_d.raw = in_value;
    plan_d.sig = {in_value[30:23] != '0, in_value[22:0]};
    plan_d.exponent = target;
    if (shift < 10'sd0) begin
      plan_d.shift = '0;
    end else if (shift > 10'sd26) begin
      plan_d.shift = SHIFT_W'(SHIFT_CAP);
    end else begin
      plan_d.shift = SHIFT_W'(shift);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      plan_s1 <= plan_d;
    end
  end

  // s2: drop the bits below the target precision
  always_comb begin
    logic [2*SIG_W-1:0] wide;

    wide = {plan_s1.sig, SIG_W'(0)} >> plan_s1.shift;

    shift_d.fmt = plan_s1.fmt;
    shift_d.ovf_nan = plan_s1.ovf_nan;
    shift_d.sign = plan_s1.sign;
    shift_d.nan = plan_s1.nan;
    shift_d.infinite = plan_s1.infinite;
    shift_d.raw = plan_s1.raw;
    shift_d.exponent = plan_s1.exponent;
    shift_d.kept = wide[2*SIG_W-1:SIG_W];
    shift_d.guard = wide[SIG_W-1];
    shift_d.sticky = (wide[SIG_W-2:0] != '0);
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      shift_s2 <= shift_d;
    end
  end

  // s3: round to nearest even
  always_comb begin
    round_d.fmt = shift_s2.fmt;
    round_d.ovf_nan = shift_s2.ovf_nan;
    round_d.sign = shift_s2.sign;
    round_d.nan = shift_s2.nan;
    round_d.infinite = shift_s2.infinite;
    round_d.raw = shift_s2.raw;
    round_d.exponent = shift_s2.exponent;
    round_d.rounded = {1'b0, shift_s2.kept} +
        (SIG_W + 1)'(shift_s2.guard && (shift_s2.sticky || shift_s2.kept[0]));
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      round_s3 <= round_d;
    end
  end

  // s4: pack, overflow after rounding with an unbounded exponent
  always_comb begin
    logic [TE_W+SIG_W:0] magnitude;
    logic [TE_W-1:0] base;
    logic overflow;

    base = (round_s3.exponent >= 10'sd1) ? TE_W'(round_s3.exponent - 10'sd1) : '0;
    if (round_s3.fmt == OUT_INT8) begin
      magnitude = (TE_W + SIG_W + 1)'(round_s3.rounded);
    end else begin
      magnitude = ((TE_W + SIG_W + 1)'(base) << man_bits(round_s3.fmt)) +
          (TE_W + SIG_W + 1)'(round_s3.rounded);
    end
    if (round_s3.fmt == OUT_INT8) begin
      overflow = (magnitude > (TE_W + SIG_W + 1)'(round_s3.sign ? 128 : 127));
    end else begin
      overflow = (magnitude > (TE_W + SIG_W + 1)'(max_code(round_s3.fmt)));
    end

    if (round_s3.fmt == OUT_INT32) begin
      code_d = round_s3.raw;
    end else if (round_s3.nan) begin
      code_d = nan_code(round_s3.fmt, round_s3.ovf_nan);
    end else if (round_s3.fmt == OUT_FP32) begin
      code_d = (round_s3.infinite && !round_s3.ovf_nan) ?
          overflow_code(OUT_FP32, 1'b0, round_s3.sign) : round_s3.raw;
    end else if (round_s3.infinite || overflow) begin
      code_d = overflow_code(round_s3.fmt, round_s3.ovf_nan, round_s3.sign);
    end else if (round_s3.fmt == OUT_INT8) begin
      code_d = 32'(round_s3.sign ? 8'(-magnitude[7:0]) : magnitude[7:0]);
    end else begin
      code_d = 32'(magnitude[30:0]);
      code_d[code_bits(round_s3.fmt)-1] = round_s3.sign;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      code_s4 <= code_d;
    end
  end

  assign out_valid = valid_s4;
  assign out_code  = code_s4;

endmodule
