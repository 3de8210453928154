package tb_lane_pkg;

  import jm_pkg::*;

  typedef logic signed [LANE_W-1:0] lane_value_t;

  // reference model of one element: value = sign * sig * 2^exp
  typedef struct {
    bit sign;
    int sig;
    int exp;
    bit nan;
    bit infinite;
  } element_t;

  function automatic element_t decode(jm_in_fmt_e fmt, logic [7:0] code);
    element_t element;
    int e;
    int m;
    element = '{sign: 1'b0, sig: 0, exp: 0, nan: 1'b0, infinite : 1'b0};
    case (fmt)
      FMT_INT8: begin
        element.sign = code[7];
        element.sig  = code[7] ? 256 - int'(code) : int'(code);
      end
      FMT_UINT8: element.sig = int'(code);
      FMT_E4M3: begin
        element.sign = code[7];
        e = int'(code[6:3]);
        m = int'(code[2:0]);
        element.nan = (e == 15) && (m == 7);
        element.sig = (e != 0) ? 8 + m : m;
        element.exp = ((e > 1) ? e : 1) - 10;
      end
      FMT_E5M2: begin
        element.sign = code[7];
        e = int'(code[6:2]);
        m = int'(code[1:0]);
        element.nan = (e == 31) && (m != 0);
        element.infinite = (e == 31) && (m == 0);
        element.sig = (e != 0) ? 4 + m : m;
        element.exp = ((e > 1) ? e : 1) - 17;
      end
      FMT_E2M1: begin
        element.sign = code[3];
        e = int'(code[2:1]);
        m = int'(code[0]);
        element.sig = (e != 0) ? 2 + m : m;
        element.exp = ((e > 1) ? e : 1) - 2;
      end
      default:   ;
    endcase
    return element;
  endfunction

  function automatic int lsb_exponent(jm_in_fmt_e a_fmt, jm_in_fmt_e b_fmt);
    if (a_fmt == FMT_E2M1) return -2;
    if (a_fmt == FMT_E4M3 && b_fmt == FMT_E4M3) return -18;
    if (a_fmt == FMT_E5M2 && b_fmt == FMT_E5M2) return -32;
    if (a_fmt == FMT_E4M3 || a_fmt == FMT_E5M2) return -25;
    return 0;
  endfunction

  typedef struct {
    bit valid;
    bit fp4;
    lane_value_t value;
    logic signed [FP4_LANE_W-1:0] fp4_sum;
    bit nan;
    bit pinf;
    bit ninf;
  } product_t;

  function automatic product_t model_product(jm_in_fmt_e a_fmt, logic [7:0] a_code,
                                             jm_in_fmt_e b_fmt, logic [7:0] b_code);
    product_t product;
    element_t a;
    element_t b;
    logic signed [127:0] magnitude;
    int lsb;
    product = '{
        valid: 1'b1,
        fp4: 1'b0,
        value: '0,
        fp4_sum: '0,
        nan: 1'b0,
        pinf: 1'b0,
        ninf: 1'b0
    };
    lsb = lsb_exponent(a_fmt, b_fmt);
    if (a_fmt == FMT_E2M1 && b_fmt == FMT_E2M1) begin
      product.fp4 = 1'b1;
      for (int half = 0; half < 2; half++) begin
        a = decode(a_fmt, 8'(a_code >> (4 * half)));
        b = decode(b_fmt, 8'(b_code >> (4 * half)));
        magnitude = 128'(a.sig * b.sig) << (a.exp + b.exp - lsb);
        product.fp4_sum += (a.sign ^ b.sign) ? -FP4_LANE_W'(magnitude) : FP4_LANE_W'(magnitude);
      end
      return product;
    end
    a = decode(a_fmt, a_code);
    b = decode(b_fmt, b_code);
    if (a.nan || b.nan || (a.infinite && b.sig == 0 && !b.infinite) || (b.infinite && a.sig == 0 && !a.infinite)) begin
      product.nan = 1'b1;
    end else if (a.infinite || b.infinite) begin
      product.pinf = !(a.sign ^ b.sign);
      product.ninf = a.sign ^ b.sign;
    end else begin
      magnitude = 128'(a.sig * b.sig) << (a.exp + b.exp - lsb);
      product.value = (a.sign ^ b.sign) ? -LANE_W'(magnitude) : LANE_W'(magnitude);
    end
    return product;
  endfunction

  // exact sum times 2^exponent, rounded to nearest even binary32
  function automatic logic [31:0] round_fp32(logic signed [127:0] sum, int exponent);
    logic sign;
    logic [255:0] magnitude;
    logic [255:0] mantissa;
    logic [255:0] remainder;
    logic [255:0] half;
    int msb;
    int result_exp;
    int lsb;
    int shift;
    if (sum == 0) return 32'h0;
    sign = sum[127];
    magnitude = 256'(sign ? -sum : sum);
    msb = 0;
    for (int bit_index = 0; bit_index < 128; bit_index++) begin
      if (magnitude[bit_index]) msb = bit_index;
    end
    result_exp = msb + exponent;
    lsb = (result_exp >= -126) ? result_exp - 23 : -149;
    shift = lsb - exponent;
    if (shift <= 0) begin
      mantissa = magnitude << (-shift);
    end else if (shift > 200) begin
      mantissa = '0;
    end else begin
      mantissa = magnitude >> shift;
      remainder = magnitude - (mantissa << shift);
      half = 256'(1) << (shift - 1);
      if (remainder > half || (remainder == half && mantissa[0])) mantissa = mantissa + 1;
    end
    if (mantissa == (256'(1) << 24)) begin
      mantissa = 256'(1) << 23;
      lsb = lsb + 1;
    end
    if (mantissa >= (256'(1) << 23)) begin
      if (lsb + 23 + 127 >= 255) return {sign, 8'hFF, 23'h0};
      return {sign, 8'(lsb + 23 + 127), mantissa[22:0]};
    end
    return {sign, 8'h00, mantissa[22:0]};
  endfunction

endpackage
