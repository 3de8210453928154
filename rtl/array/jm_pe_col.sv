module jm_pe_col
  import jm_pkg::*;
  import jm_array_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  jm_pe_act_t [jm_array_dim(BUILD)-1:0] left_col_act,
    output jm_pe_act_t [jm_array_dim(BUILD)-1:0] col_right_act_q,

    input logic       [jm_array_dim(BUILD)-1:0]      array_col_wt_valid,
    input logic       [jm_array_dim(BUILD)-1:0]      array_col_wt_bank,
    input jm_in_fmt_e [jm_array_dim(BUILD)-1:0]      array_col_wt_fmt,
    input logic       [jm_array_dim(BUILD)-1:0][7:0] array_col_wt_data,

    output jm_lane_t col_colred_upper_s2,
    output jm_lane_t col_colred_lower_s2
);

  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned HALF = ROWS / 2;

  jm_lane_t [ROWS-1:0] psum_in;
  jm_lane_t [ROWS-1:0] psum_out;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    // both halves restart their FP4 lanes every BLOCK_K / 2 rows
    localparam int unsigned FP4_LANE = (row % HALF) / (BLOCK_K / 2);

    // the upper half passes down from row 0, the lower half up from row R - 1
    if (row == 0 || row == ROWS - 1) begin : g_edge
      assign psum_in[row] = '0;
    end else if (row < HALF) begin : g_down
      assign psum_in[row] = psum_out[row-1];
    end else begin : g_up
      assign psum_in[row] = psum_out[row+1];
    end

    jm_pe #(
        .FP4_LANE(FP4_LANE)
    ) u_pe (
        .clk              (clk),
        .rst_n            (rst_n),
        .left_pe_act      (left_col_act[row]),
        .pe_right_act_q   (col_right_act_q[row]),
        .array_pe_wt_valid(array_col_wt_valid[row]),
        .array_pe_wt_bank (array_col_wt_bank[row]),
        .array_pe_wt_fmt  (array_col_wt_fmt[row]),
        .array_pe_wt_data (array_col_wt_data[row]),
        .prev_pe_psum     (psum_in[row]),
        .pe_next_psum_s2  (psum_out[row])
    );
  end

  assign col_colred_upper_s2 = psum_out[HALF-1];
  assign col_colred_lower_s2 = psum_out[HALF];

endmodule
