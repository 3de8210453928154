// the large-build column is wrapped in a module without parameters for use as a Verilator
// hierarchical block, because Verilator rebuilds a parameterized block inside its parent
module jm_pe_col_large
  import jm_pkg::*;
  import jm_array_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  jm_pe_act_t [jm_array_dim(JM_BUILD_LARGE)-1:0] left_col_act,
    output jm_pe_act_t [jm_array_dim(JM_BUILD_LARGE)-1:0] col_right_act_q,

    input logic       [jm_array_dim(JM_BUILD_LARGE)-1:0]      array_col_wt_valid,
    input logic       [jm_array_dim(JM_BUILD_LARGE)-1:0]      array_col_wt_bank,
    input jm_in_fmt_e [jm_array_dim(JM_BUILD_LARGE)-1:0]      array_col_wt_fmt,
    input logic       [jm_array_dim(JM_BUILD_LARGE)-1:0][7:0] array_col_wt_data,

    output jm_lane_t col_colred_upper_s2,
    output jm_lane_t col_colred_lower_s2
);

  jm_pe_col #(
      .BUILD(JM_BUILD_LARGE)
  ) u_col (
      .clk                (clk),
      .rst_n              (rst_n),
      .left_col_act       (left_col_act),
      .col_right_act_q    (col_right_act_q),
      .array_col_wt_valid (array_col_wt_valid),
      .array_col_wt_bank  (array_col_wt_bank),
      .array_col_wt_fmt   (array_col_wt_fmt),
      .array_col_wt_data  (array_col_wt_data),
      .col_colred_upper_s2(col_colred_upper_s2),
      .col_colred_lower_s2(col_colred_lower_s2)
  );

endmodule
