module jm_feed_launch
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic     pass_valid,
    input  logic     pass_bank,
    input  logic     pass_loaded,
    // addresses and strides belong to the readers
    /* verilator lint_off UNUSEDSIGNAL */
    input  jm_pass_t pass,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     pass_done,

    input  logic                                 row_valid,
    output logic                                 row_pop,
    input  logic [jm_cfg#(BUILD)::ROWS-1:0][7:0] row_data,

    output jm_cfg#(BUILD)::act_row_t launch_row
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned ROWS = cfg::ROWS;
  localparam int unsigned HIST = L_ACC - 1;
  localparam int unsigned WINDOW_W = $clog2(L_ACC);
  localparam int unsigned PASS_ROWS_W = 10;
  localparam int unsigned DIM_W = 17;
  localparam logic [7:0] SCALE_ONE = 8'h7F;

  typedef cfg::act_row_t act_row_t;

  logic     [PASS_ROWS_W-1:0] row_idx_q;
  logic     [PASS_ROWS_W-1:0] row_count_q;
  logic     [       HIST-1:0] hist_q;
  logic     [   WINDOW_W-1:0] window_q;
  act_row_t                   launch_q;

  logic                       spacing_ok;
  logic                       go;
  logic                       row_last;
  logic     [       ROWS-1:0] k_mask;
  act_row_t                   launch_next;

  // A later pass of a tile may launch row m only when row m of the pass before
  // went L_ACC cycles earlier, which holds while fewer than rows valid rows
  // were launched in the last L_ACC-1 cycles.
  assign spacing_ok = pass.first || (PASS_ROWS_W'(window_q) < pass.rows);
  assign go = pass_valid && pass_loaded && row_valid && spacing_ok && !flush;
  assign row_last = (row_count_q == pass.rows);
  assign row_pop = go;
  assign pass_done = go && row_last;

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      k_mask[k] = (DIM_W'(k) < pass.k_valid);
    end
  end

  // row under launch, zero when nothing is launched
  always_comb begin
    launch_next = '0;
    if (go) begin
      launch_next.ctrl.valid = 1'b1;
      launch_next.ctrl.bank = pass_bank;
      launch_next.ctrl.tag.a_fmt = pass.a_fmt;
      launch_next.ctrl.tag.b_fmt = pass.b_fmt;
      launch_next.ctrl.tag.half = pass.half;
      launch_next.ctrl.tag.row = ACC_ROW_W'(row_idx_q);
      launch_next.ctrl.tag.first = pass.first;
      launch_next.ctrl.tag.last = pass.last && row_last;
      launch_next.ctrl.a_scale = {BLOCKS_MAX{SCALE_ONE}};
      for (int k = 0; k < ROWS; k++) begin
        launch_next.data[k] = k_mask[k] ? row_data[k] : 8'h00;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= '0;
    end else begin
      launch_q <= launch_next;
    end
  end

  assign launch_row = launch_q;

  // row within the pass, and rows launched including it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_idx_q   <= '0;
      row_count_q <= PASS_ROWS_W'(1);
    end else if (flush || pass_done) begin
      row_idx_q   <= '0;
      row_count_q <= PASS_ROWS_W'(1);
    end else if (go) begin
      row_idx_q   <= row_idx_q + 1'b1;
      row_count_q <= row_count_q + 1'b1;
    end
  end

  // valid rows decided in the last L_ACC-1 cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q   <= '0;
      window_q <= '0;
    end else begin
      hist_q <= {hist_q[HIST-2:0], go};
      if (go != hist_q[HIST-1]) begin
        window_q <= go ? window_q + 1'b1 : window_q - 1'b1;
      end
    end
  end

endmodule
