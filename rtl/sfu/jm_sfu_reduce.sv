module jm_sfu_reduce
  import jm_pkg::*;
  import jm_sfu_pkg::*;
  import jm_sfu_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input jm_sfu_fn_e        in_fn,
    input logic       [31:0] in_arg,

    output logic     out_valid,
    output sfu_tag_t out_tag,
    output sfu_vec_t out_vec
);

  localparam int unsigned MAG_W = 52;
  localparam int unsigned GELU_W = 36;
  localparam int unsigned HALF_W = 18;
  localparam int unsigned PART_W = 55;
  localparam int unsigned SQUARE_W = 40;
  localparam int unsigned POLY_W = 37;
  localparam int unsigned W_W = 41;
  localparam int unsigned STAGES = 11;
  localparam logic [MAG_W-1:0] MAG_LIMIT = MAG_W'(1) << 51;
  localparam logic [W_W-1:0] W_LIMIT = W_W'(1) << 39;

  typedef struct packed {
    sfu_tag_t tag;
    logic [MAG_W-1:0] magnitude;
    logic [GELU_W-1:0] gelu_x;
    logic gelu_big;
    logic [23:0] normal;
    logic signed [9:0] normal_exponent;
    logic signed [SFU_U_W-1:0] u;
    logic [PART_W-1:0] partial_low;
    logic [PART_W-1:0] partial_high;
    logic [SQUARE_W-1:0] square;
    logic [POLY_W-1:0] poly;
    logic [W_W-2:0] gelu_w;
    logic signed [63:0] kl;
  } prep_t;

  logic [STAGES-1:0] valid;
  prep_t [STAGES-1:1] prep_d;
  prep_t [STAGES-1:1] prep;
  sfu_tag_t tag_d;
  sfu_vec_t vec_d;

  function automatic logic [4:0] leading_zeros24(logic [23:0] value);
    leading_zeros24 = 5'd24;
    for (int i = 0; i < 24; i++) begin
      if (value[i]) begin
        leading_zeros24 = 5'(23 - i);
      end
    end
  endfunction

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  // s1: decode, fixed-point magnitudes, normalized significand
  always_comb begin
    logic [7:0] biased;
    logic [23:0] significand;
    logic signed [9:0] exponent;
    logic signed [9:0] shift;
    logic [4:0] zeros;

    biased = in_arg[30:23];
    significand = {biased != '0, in_arg[22:0]};
    exponent = (biased == '0) ? -10'sd126 : $signed({2'b0, biased}) - 10'sd127;
    zeros = leading_zeros24(significand);

    prep_d[1] = '0;
    prep_d[1].tag.fn = in_fn;
    prep_d[1].tag.arg = in_arg;
    prep_d[1].tag.tanh_small = (in_fn == SFU_TANH) && (biased < 8'd126);

    shift = exponent + 10'sd21;
    if (biased >= 8'd134) begin
      prep_d[1].magnitude = MAG_LIMIT;
    end else if (shift >= 0) begin
      prep_d[1].magnitude = MAG_W'(significand) << shift;
    end else begin
      prep_d[1].magnitude = MAG_W'(significand) >> (-shift);
    end

    shift = exponent + 10'sd9;
    prep_d[1].gelu_big = biased >= 8'd131;
    if (biased >= 8'd131) begin
      prep_d[1].gelu_x = '0;
    end else if (shift >= 0) begin
      prep_d[1].gelu_x = GELU_W'(significand) << shift;
    end else begin
      prep_d[1].gelu_x = GELU_W'(significand) >> (-shift);
    end

    prep_d[1].normal = significand << zeros;
    prep_d[1].normal_exponent = exponent - $signed({5'b0, zeros});
  end

  // s2: exponential argument, gelu square partial products
  always_comb begin
    logic [MAG_W:0] doubled;

    doubled = {prep[1].magnitude, 1'b0};
    prep_d[2] = prep[1];
    prep_d[2].partial_low = PART_W'(prep[1].gelu_x * prep[1].gelu_x[HALF_W-1:0]);
    prep_d[2].partial_high = PART_W'(prep[1].gelu_x * prep[1].gelu_x[GELU_W-1:HALF_W]);
    unique case (prep[1].tag.fn)
      SFU_EXP: begin
        prep_d[2].u = prep[1].tag.arg[31] ? -$signed({1'b0, prep[1].magnitude}) :
            $signed({1'b0, prep[1].magnitude});
      end
      SFU_SIGMOID, SFU_SILU: begin
        prep_d[2].u = prep[1].tag.arg[31] ? $signed({1'b0, prep[1].magnitude}) :
            -$signed({1'b0, prep[1].magnitude});
      end
      SFU_TANH: begin
        prep_d[2].u = (doubled > {1'b0, MAG_LIMIT}) ? $signed({1'b0, MAG_LIMIT}) : $signed(doubled);
      end
      default: begin
        prep_d[2].u = '0;
      end
    endcase
  end

  // s3: gelu square, 32 fraction bits
  always_comb begin
    logic [2*GELU_W-1:0] total;

    total = (2 * GELU_W)'(prep[2].partial_low) + ((2 * GELU_W)'(prep[2].partial_high) << HALF_W);
    prep_d[3] = prep[2];
    prep_d[3].square = SQUARE_W'(total >> 32);
  end

  // s4: cubic coefficient partial products
  always_comb begin
    prep_d[4] = prep[3];
    prep_d[4].partial_low = PART_W'(SFU_GELU_B * prep[3].square[SQUARE_W/2-1:0]);
    prep_d[4].partial_high = PART_W'(SFU_GELU_B * prep[3].square[SQUARE_W-1:SQUARE_W/2]);
  end

  // s5: polynomial a + b x^2
  always_comb begin
    logic [74:0] total;

    total = (75'(SFU_GELU_A) << 32) + 75'(prep[4].partial_low) + (75'(prep[4].partial_high) << (SQUARE_W / 2));
    prep_d[5] = prep[4];
    prep_d[5].poly = POLY_W'(total >> 32);
  end

  // s6: w partial products
  always_comb begin
    prep_d[6] = prep[5];
    prep_d[6].partial_low = PART_W'(prep[5].poly * prep[5].gelu_x[HALF_W-1:0]);
    prep_d[6].partial_high = PART_W'(prep[5].poly * prep[5].gelu_x[GELU_W-1:HALF_W]);
  end

  // s7: w = x (a + b x^2), saturated at 128
  always_comb begin
    logic [POLY_W+GELU_W-1:0] total;
    logic [W_W-1:0] w;

    total = (POLY_W+GELU_W)'(prep[6].partial_low) + ((POLY_W+GELU_W)'(prep[6].partial_high) << HALF_W);
    w = W_W'(total >> 32);
    prep_d[7] = prep[6];
    prep_d[7].gelu_w = (prep[6].gelu_big || (w > W_LIMIT)) ? W_LIMIT[W_W-2:0] : w[W_W-2:0];
  end

  // s8: gelu exponential argument -w with 44 fraction bits
  always_comb begin
    logic signed [SFU_U_W-1:0] scaled;

    scaled = $signed({1'b0, prep[7].gelu_w, 12'b0});
    prep_d[8] = prep[7];
    if (prep[7].tag.fn == SFU_GELU) begin
      prep_d[8].u = prep[7].tag.arg[31] ? scaled : -scaled;
    end
  end

  // s9: k = round(u log2 e) from u with 8 fraction bits
  always_comb begin
    logic signed [16:0] coarse;
    logic signed [35:0] product;

    coarse = 17'(prep[8].u >>> 36);
    product = 36'(coarse) * $signed({1'b0, SFU_LOG2E}) + 36'sd8388608;
    prep_d[9] = prep[8];
    prep_d[9].tag.k = 10'(product >>> 24);
  end

  // s10: k ln2, 52 fraction bits
  always_comb begin
    prep_d[10] = prep[9];
    prep_d[10].kl = 64'(prep[9].tag.k) * $signed({11'b0, SFU_LN2});
  end

  // s11: r = u - k ln2 and the CORDIC start vector
  always_comb begin
    logic signed [SFU_W-1:0] r;
    logic signed [SFU_W-1:0] root;
    logic signed [9:0] root_exponent;
    logic odd;

    r = SFU_W'(prep[10].u - SFU_U_W'(prep[10].kl >>> 8));
    odd = prep[10].normal_exponent[0];
    root = odd ? SFU_W'(prep[10].normal) <<< 20 : SFU_W'(prep[10].normal) <<< 21;
    root_exponent = odd ? prep[10].normal_exponent + 10'sd1 : prep[10].normal_exponent;

    tag_d = prep[10].tag;
    vec_d.mode = MODE_ROTATE;
    vec_d.x = SFU_INV_GAIN;
    vec_d.y = '0;
    vec_d.z = prep[10].tag.tanh_small ? SFU_W'(prep[10].magnitude) : r;
    unique case (prep[10].tag.fn)
      SFU_RSQRT: begin
        vec_d.mode = MODE_VECTOR;
        vec_d.x = root + (SFU_ONE >>> 2);
        vec_d.y = root - (SFU_ONE >>> 2);
        vec_d.z = '0;
        tag_d.scale = -(root_exponent >>> 1);
      end
      SFU_RECIP: begin
        vec_d.mode = MODE_PASS;
        vec_d.x = SFU_W'(prep[10].normal) <<< 21;
        vec_d.y = SFU_ONE;
        vec_d.z = '0;
        tag_d.scale = -prep[10].normal_exponent;
      end
      SFU_NONE: begin
        vec_d.mode = MODE_PASS;
      end
      default: begin
      end
    endcase
  end

  // stage registers
  always_ff @(posedge clk) begin
    if (in_valid) begin
      prep[1] <= prep_d[1];
    end
    for (int stage = 2; stage < STAGES; stage++) begin
      if (valid[stage-2]) begin
        prep[stage] <= prep_d[stage];
      end
    end
    if (valid[STAGES-2]) begin
      out_tag <= tag_d;
      out_vec <= vec_d;
    end
  end

  assign out_valid = valid[STAGES-1];

endmodule
