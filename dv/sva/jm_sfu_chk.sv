module jm_sfu_chk
  import jm_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic       [LANES-1:0]       vpu_sfu_valid_s0,
    input jm_sfu_fn_e [LANES-1:0]       vpu_sfu_fn_s0,
    input logic       [LANES-1:0][31:0] vpu_sfu_arg_s0,
    input logic       [LANES-1:0]       sfu_vpu_valid_o,
    input logic       [LANES-1:0][31:0] sfu_vpu_result_o
);

  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  logic [$clog2(SFU_LATENCY+1)-1:0] cycles;
  logic settled;

  // results are checked once the pipeline holds only arguments from after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (!settled) begin
      cycles <= cycles + 1'b1;
    end
  end

  assign settled = cycles == $bits(cycles)'(SFU_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sfu_vpu_valid_o));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // fixed latency, no stall
    assert property (@(posedge clk) disable iff (!rst_n) settled |-> sfu_vpu_valid_o[lane] == $past(
        vpu_sfu_valid_s0[lane], SFU_LATENCY
    ))
    else $error("lane %0d: valid out of step with its argument", lane);

    assert property (@(posedge clk) disable iff (!rst_n) sfu_vpu_valid_o[lane] |-> !$isunknown(
        sfu_vpu_result_o[lane]
    ));

    // pass-through and canonical NaN
    assert property (@(posedge clk) disable iff (!rst_n) settled && sfu_vpu_valid_o[lane] && $past(
        vpu_sfu_fn_s0[lane], SFU_LATENCY
    ) == SFU_NONE |-> sfu_vpu_result_o[lane] == $past(
        vpu_sfu_arg_s0[lane], SFU_LATENCY
    ))
    else $error("lane %0d: SFU_NONE changed its argument", lane);

    assert property (@(posedge clk) disable iff (!rst_n) settled && sfu_vpu_valid_o[lane] && $past(
        vpu_sfu_fn_s0[lane], SFU_LATENCY
    ) != SFU_NONE && $past(
        vpu_sfu_arg_s0[lane][30:23], SFU_LATENCY
    ) == 8'hFF && $past(
        vpu_sfu_arg_s0[lane][22:0], SFU_LATENCY
    ) != '0 |-> sfu_vpu_result_o[lane] == CANONICAL_NAN)
    else $error("lane %0d: NaN argument without the canonical NaN", lane);
  end

  // every function on every special argument class, in any lane
  typedef enum logic [2:0] {
    ARG_NORMAL,
    ARG_NAN,
    ARG_POS_INF,
    ARG_NEG_INF,
    ARG_POS_ZERO,
    ARG_NEG_ZERO,
    ARG_SUBNORMAL
  } arg_class_e;

  function automatic arg_class_e arg_class(logic [31:0] arg);
    if (arg[30:23] == 8'hFF) begin
      return (arg[22:0] != '0) ? ARG_NAN : arg[31] ? ARG_NEG_INF : ARG_POS_INF;
    end
    if (arg[30:23] == 8'h00) begin
      return (arg[22:0] != '0) ? ARG_SUBNORMAL : arg[31] ? ARG_NEG_ZERO : ARG_POS_ZERO;
    end
    return ARG_NORMAL;
  endfunction

  covergroup cg_special with function sample (jm_sfu_fn_e fn, arg_class_e value);
    cp_function: coverpoint fn {
      bins exp = {SFU_EXP};
      bins tanh = {SFU_TANH};
      bins sigmoid = {SFU_SIGMOID};
      bins gelu = {SFU_GELU};
      bins silu = {SFU_SILU};
      bins recip = {SFU_RECIP};
      bins rsqrt = {SFU_RSQRT};
    }
    cp_class: coverpoint value {
      bins nan = {ARG_NAN};
      bins pos_inf = {ARG_POS_INF};
      bins neg_inf = {ARG_NEG_INF};
      bins pos_zero = {ARG_POS_ZERO};
      bins neg_zero = {ARG_NEG_ZERO};
      bins subnormal = {ARG_SUBNORMAL};
    }
    x_function_class: cross cp_function, cp_class;
  endgroup

  cg_special special_cover = new;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && vpu_sfu_valid_s0[lane] && arg_class(vpu_sfu_arg_s0[lane]) != ARG_NORMAL) begin
        special_cover.sample(vpu_sfu_fn_s0[lane], arg_class(vpu_sfu_arg_s0[lane]));
      end
    end
  end

endmodule
