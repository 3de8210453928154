module jm_sfu_operands
  import jm_pkg::*;
  import jm_sfu_pkg::*;
  import jm_sfu_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     in_valid,
    input sfu_tag_t in_tag,
    input sfu_vec_t in_vec,

    output logic     out_valid,
    output sfu_tag_t out_tag,
    output sfu_vec_t out_vec
);

  logic valid_s1;
  logic valid_s2;
  sfu_tag_t tag_s1;
  sfu_tag_t tag_s2;
  sfu_tag_t tag_d1;
  sfu_tag_t tag_d2;
  sfu_tag_t tag_d3;
  sfu_vec_t vec_s1;
  sfu_vec_t vec_s2;
  sfu_vec_t vec_d1;
  sfu_vec_t vec_d2;
  sfu_vec_t vec_d3;

  function automatic logic exp_family(jm_sfu_fn_e fn, logic tanh_small);
    return (fn == SFU_EXP) || (fn == SFU_SIGMOID) || (fn == SFU_SILU) || (fn == SFU_GELU) ||
        ((fn == SFU_TANH) && !tanh_small);
  endfunction

  function automatic logic [5:0] leading_zeros48(logic [SFU_W-1:0] value);
    leading_zeros48 = 6'd48;
    for (int i = 0; i < SFU_W; i++) begin
      if (value[i]) begin
        leading_zeros48 = 6'(SFU_W - 1 - i);
      end
    end
  endfunction

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      out_valid <= valid_s2;
    end
  end

  // s1: e^r = cosh r + sinh r, kept in z
  always_comb begin
    tag_d1 = in_tag;
    vec_d1 = in_vec;
    if (exp_family(in_tag.fn, in_tag.tanh_small)) begin
      vec_d1.z = in_vec.x + in_vec.y;
    end
  end

  // s2: numerator in y and denominator in x
  always_comb begin
    logic [9:0] amount;

    tag_d2 = tag_s1;
    vec_d2 = vec_s1;
    amount = tag_s1.k[9] ? 10'(-tag_s1.k) : 10'(tag_s1.k);
    if (tag_s1.fn == SFU_EXP) begin
      vec_d2.y = vec_s1.z;
      tag_d2.scale = tag_s1.scale + tag_s1.k;
    end else if (exp_family(tag_s1.fn, tag_s1.tanh_small)) begin
      vec_d2.y = SFU_ONE;
      if (!tag_s1.k[9]) begin
        vec_d2.x = vec_s1.z + (SFU_ONE >>> amount);
        tag_d2.scale = tag_s1.scale - tag_s1.k;
      end else begin
        vec_d2.x = SFU_ONE + (vec_s1.z >>> amount);
      end
    end else if (tag_s1.fn == SFU_RSQRT) begin
      vec_d2.y = SFU_GAIN;
    end
  end

  // s3: both operands into [1, 2), then linear vectoring
  always_comb begin
    logic [5:0] shift;

    tag_d3 = tag_s2;
    vec_d3 = vec_s2;
    shift  = leading_zeros48(vec_s2.y) - 6'd3;
    if ((tag_s2.fn != SFU_EXP) && (tag_s2.fn != SFU_NONE)) begin
      vec_d3.mode = MODE_DIVIDE;
      vec_d3.z = '0;
      if (vec_s2.x >= (SFU_ONE <<< 1)) begin
        vec_d3.x = vec_s2.x >>> 1;
        tag_d3.scale = tag_s2.scale - 10'sd1;
      end else if (vec_s2.x < SFU_ONE) begin
        vec_d3.x = vec_s2.x <<< 1;
        tag_d3.scale = tag_s2.scale + 10'sd1;
      end
      if ((vec_s2.y > 0) && (vec_s2.y < SFU_ONE)) begin
        vec_d3.y = vec_s2.y <<< shift;
        tag_d3.scale = tag_d3.scale - $signed({4'b0, shift});
      end
    end else begin
      vec_d3.mode = MODE_PASS;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_s1 <= tag_d1;
      vec_s1 <= vec_d1;
    end
    if (valid_s1) begin
      tag_s2 <= tag_d2;
      vec_s2 <= vec_d2;
    end
    if (valid_s2) begin
      out_tag <= tag_d3;
      out_vec <= vec_d3;
    end
  end

endmodule
