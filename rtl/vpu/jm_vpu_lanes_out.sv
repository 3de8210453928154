module jm_vpu_lanes_out
  import jm_pkg::*;
  import jm_vpu_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input jm_vpu_cfg#(BUILD)::ctrl_t                                       ctrl_norm,
    input logic                      [jm_vpu_cfg#(BUILD)::LANES-1:0][31:0] result,

    output jm_vpu_cfg#(BUILD)::ctrl_t                                       ctrl_out,
    output logic                      [jm_vpu_cfg#(BUILD)::LANES-1:0][31:0] code,

    output logic        red_valid,
    output logic [31:0] red_value
);

  typedef jm_vpu_cfg#(BUILD) vcfg;
  localparam int unsigned LANES = jm_lanes(BUILD);

  typedef vcfg::ctrl_t ctrl_t;

  ctrl_t ctrl_fp;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lanes keep their own valids, the control pipes are the ones flushed on abort
  logic [LANES-1:0] fp_valid;
  logic [LANES-1:0] code_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][31:0] fp_value;
  logic [31:0] recip_q;

  // the reciprocal beat leaves the unit just ahead of its row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_q <= FP32_ONE;
    end else if (ctrl_norm.valid && ctrl_norm.recip) begin
      recip_q <= result[0];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_out
    jm_vpu_lane_out u_lane_out (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (ctrl_norm.valid && ctrl_norm.data),
        .in_raw      (ctrl_norm.raw),
        .in_value    (result[lane]),
        .in_recip    (ctrl_norm.normalize ? recip_q : FP32_ONE),
        .in_fmt      (ctrl_norm.out_fmt),
        .in_ovf_nan  (ctrl_norm.ovf_nan),
        .out_fp_valid(fp_valid[lane]),
        .out_fp      (fp_value[lane]),
        .out_valid   (code_valid[lane]),
        .out_code    (code[lane])
    );
  end

  jm_vpu_pipe #(
      .T    (ctrl_t),
      .DEPTH(NORM_LAT)
  ) u_ctrl_fp (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (abort),
      .in_data (ctrl_norm),
      .out_data(ctrl_fp)
  );

  jm_vpu_pipe #(
      .T    (ctrl_t),
      .DEPTH(CVT_LAT)
  ) u_ctrl_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (abort),
      .in_data (ctrl_fp),
      .out_data(ctrl_out)
  );

  // row reductions
  jm_vpu_reduce #(
      .LANES(LANES)
  ) u_reduce (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (abort),
      .in_valid     (ctrl_fp.valid && ctrl_fp.reduce),
      .in_max       (ctrl_fp.max),
      .in_row_last  (ctrl_fp.row_last),
      .in_lane_valid(ctrl_fp.lane_valid),
      .in_values    (fp_value),
      .out_valid    (red_valid),
      .out_value    (red_value)
  );

endmodule
