module jm_sfu_lane
  import jm_pkg::*;
  import jm_sfu_pkg::*;
  import jm_sfu_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input jm_sfu_fn_e        in_fn,
    input logic       [31:0] in_arg,

    output logic        out_valid,
    output logic [31:0] out_result
);

  logic hyp_valid[SFU_HYP_STAGES+1];
  sfu_tag_t hyp_tag[SFU_HYP_STAGES+1];
  sfu_vec_t hyp_vec[SFU_HYP_STAGES+1];
  logic div_valid[SFU_DIV_STAGES+1];
  sfu_tag_t div_tag[SFU_DIV_STAGES+1];
  sfu_vec_t div_vec[SFU_DIV_STAGES+1];

  // argument reduction and start vector
  jm_sfu_reduce u_reduce (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_fn    (in_fn),
      .in_arg   (in_arg),
      .out_valid(hyp_valid[0]),
      .out_tag  (hyp_tag[0]),
      .out_vec  (hyp_vec[0])
  );

  // hyperbolic rotation and vectoring
  for (genvar stage = 0; stage < SFU_HYP_STAGES; stage++) begin : g_hyp
    jm_sfu_stage #(
        .ITERATION(SFU_HYP_ITERATION[stage])
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (hyp_valid[stage]),
        .in_tag   (hyp_tag[stage]),
        .in_vec   (hyp_vec[stage]),
        .out_valid(hyp_valid[stage+1]),
        .out_tag  (hyp_tag[stage+1]),
        .out_vec  (hyp_vec[stage+1])
    );
  end

  // division operands
  jm_sfu_operands u_operands (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hyp_valid[SFU_HYP_STAGES]),
      .in_tag   (hyp_tag[SFU_HYP_STAGES]),
      .in_vec   (hyp_vec[SFU_HYP_STAGES]),
      .out_valid(div_valid[0]),
      .out_tag  (div_tag[0]),
      .out_vec  (div_vec[0])
  );

  // linear vectoring
  for (genvar stage = 0; stage < SFU_DIV_STAGES; stage++) begin : g_div
    jm_sfu_stage #(
        .ITERATION(stage)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (div_valid[stage]),
        .in_tag   (div_tag[stage]),
        .in_vec   (div_vec[stage]),
        .out_valid(div_valid[stage+1]),
        .out_tag  (div_tag[stage+1]),
        .out_vec  (div_vec[stage+1])
    );
  end

  // result rounding and special values
  jm_sfu_round u_round (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (div_valid[SFU_DIV_STAGES]),
      .in_tag    (div_tag[SFU_DIV_STAGES]),
      .in_vec    (div_vec[SFU_DIV_STAGES]),
      .out_valid (out_valid),
      .out_result(out_result)
  );

endmodule
