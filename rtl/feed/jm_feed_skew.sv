module jm_feed_skew
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input jm_cfg#(BUILD)::act_row_t                                 launch_row,
    // the large build never splits a row
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     [jm_cfg#(BUILD)::ROWS-1:0][7:0] launch_split_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output jm_cfg#(BUILD)::act_elem_t [jm_cfg#(BUILD)::ROWS-1:0] feed_array_act,
    output jm_cfg#(BUILD)::row_tag_t                             feed_array_tag
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned MAX_DELAY = ROWS / 2 - 1;

  // row control shared by every element of a row
  typedef struct packed {
    logic       valid;
    logic       bank;
    jm_in_fmt_e a_fmt;
    jm_in_fmt_e b_fmt;
  } elem_ctrl_t;

  elem_ctrl_t ctrl_tap[MAX_DELAY+1];
  elem_ctrl_t ctrl_q  [1:MAX_DELAY];

  assign feed_array_tag = launch_row.ctrl;

  assign ctrl_tap[0].valid = launch_row.ctrl.valid;
  assign ctrl_tap[0].bank = launch_row.ctrl.bank;
  assign ctrl_tap[0].a_fmt = launch_row.ctrl.tag.a_fmt;
  assign ctrl_tap[0].b_fmt = launch_row.ctrl.tag.b_fmt;

  // control delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= MAX_DELAY; i++) begin
        ctrl_q[i] <= '0;
      end
    end else begin
      ctrl_q[1] <= ctrl_tap[0];
      for (int i = 2; i <= MAX_DELAY; i++) begin
        ctrl_q[i] <= ctrl_q[i-1];
      end
    end
  end

  for (genvar i = 1; i <= MAX_DELAY; i++) begin : g_tap
    assign ctrl_tap[i] = ctrl_q[i];
  end

  // the split byte of a row travels beside its element, the large build never splits
  localparam int unsigned ELEM_W = (BUILD == JM_BUILD_SMALL) ? 16 : 8;

  // folded skew, array row k waits k cycles in the upper half and R-1-k in the lower
  for (genvar k = 0; k < ROWS; k++) begin : g_row
    localparam int unsigned DELAY = (k < ROWS / 2) ? k : ROWS - 1 - k;
    logic [ELEM_W-1:0] elem_in;
    logic [ELEM_W-1:0] elem_out;

    if (ELEM_W > 8) begin : g_split_in
      assign elem_in = {launch_split_data[k], launch_row.data[k]};
    end else begin : g_plain_in
      assign elem_in = launch_row.data[k];
    end

    if (DELAY == 0) begin : g_direct
      assign elem_out = elem_in;
    end else begin : g_line
      logic [ELEM_W-1:0] line_q[DELAY];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int i = 0; i < DELAY; i++) begin
            line_q[i] <= '0;
          end
        end else begin
          line_q[0] <= elem_in;
          for (int i = 1; i < DELAY; i++) begin
            line_q[i] <= line_q[i-1];
          end
        end
      end

      assign elem_out = line_q[DELAY-1];
    end

    assign feed_array_act[k].valid = ctrl_tap[DELAY].valid;
    assign feed_array_act[k].bank  = ctrl_tap[DELAY].bank;
    assign feed_array_act[k].a_fmt = ctrl_tap[DELAY].a_fmt;
    assign feed_array_act[k].b_fmt = ctrl_tap[DELAY].b_fmt;
    assign feed_array_act[k].data  = elem_out[7:0];

    if (ELEM_W > 8) begin : g_split_out
      assign feed_array_act[k].split_data = elem_out[ELEM_W-1:8];
    end else begin : g_plain_out
      assign feed_array_act[k].split_data = 8'h00;
    end
  end

endmodule
