module jm_feed_launch
  import jm_pkg::*;
  import jm_feed_pkg::*;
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

    input  logic                                          row_valid,
    output logic                                          row_pop,
    input  logic          [jm_cfg#(BUILD)::LINE_BITS-1:0] row_data,
    // only the offset of a row line is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  jm_feed_meta_t                                 row_meta,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                       scale_valid,
    output logic                       scale_pop,
    input  logic [BLOCKS_MAX-1:0][7:0] scale,

    output logic launch_go,
    output logic launch_split,

    output jm_cfg#(BUILD)::act_row_t                                 launch_row,
    output logic                     [jm_cfg#(BUILD)::ROWS-1:0][7:0] launch_split_data
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned CHUNK_LSB = $clog2(ROWS);
  localparam int unsigned HIST = L_ACC - 1;
  localparam int unsigned WINDOW_W = $clog2(L_ACC);
  localparam int unsigned PASS_ROWS_W = 10;
  localparam int unsigned DIM_W = 17;
  localparam bit SMALL = (BUILD == JM_BUILD_SMALL);
  localparam int unsigned EARLY = ROWS / 2;

  typedef cfg::act_row_t act_row_t;
  typedef logic [ROWS-1:0][7:0] elems_t;

  logic     [PASS_ROWS_W-1:0]      row_idx_q;
  logic     [PASS_ROWS_W-1:0]      row_count_q;
  logic     [       HIST-1:0]      hist_q;
  logic     [   WINDOW_W-1:0]      window_q;
  act_row_t                        launch_q;
  elems_t                          split_q;

  logic                            fp4;
  logic                            split;
  logic                            spacing_ok;
  logic                            split_ok;
  logic                            go;
  logic                            row_last;
  logic     [ LINE_BYTES-1:0][7:0] row_bytes;
  act_row_t                        launch_next;
  elems_t                          split_next;

  assign fp4 = feed_is_fp4(pass.a_fmt);
  assign split = feed_split(BUILD, pass.a_fmt, pass.b_fmt);

  // A later pass of a tile may launch row m only when row m of the pass before
  // went L_ACC cycles earlier, which holds while fewer than rows valid rows
  // were launched in the last L_ACC-1 cycles.
  assign spacing_ok = pass.first || (PASS_ROWS_W'(window_q) < pass.rows);
  assign go = pass_valid && pass_loaded && row_valid && (!pass.a_scaled || scale_valid)
      && spacing_ok && split_ok && !flush;
  assign row_last = (row_count_q == pass.rows);
  assign row_pop = go;
  assign scale_pop = go && pass.a_scaled;
  assign pass_done = go && row_last;
  assign launch_go = go;
  assign launch_split = split;

  // a split row must not reach column C/2 together with an unsplit row launched
  // eight cycles before it
  if (SMALL) begin : g_split_rule
    logic [EARLY-1:0] unsplit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unsplit_q <= '0;
      end else if ((go && !split) || (unsplit_q != '0)) begin
        unsplit_q <= {unsplit_q[EARLY-2:0], go && !split};
      end
    end

    assign split_ok = !split || !unsplit_q[EARLY-1];
  end else begin : g_no_split_rule
    assign split_ok = 1'b1;
  end

  // the small build reads half lines outside split passes
  if (LINE_BYTES > ROWS) begin : g_chunk
    assign row_bytes = row_meta.offset[CHUNK_LSB] ? (row_data >> (8 * ROWS)) : row_data;
  end else begin : g_line
    assign row_bytes = row_data;
  end

  // row under launch, zero when nothing is launched and past K
  always_comb begin
    launch_next = '0;
    split_next  = '0;
    if (go) begin
      launch_next.ctrl.valid = 1'b1;
      launch_next.ctrl.bank = pass_bank;
      launch_next.ctrl.tag.a_fmt = pass.a_fmt;
      launch_next.ctrl.tag.b_fmt = pass.b_fmt;
      launch_next.ctrl.tag.half = pass.half;
      launch_next.ctrl.tag.row = ACC_ROW_W'(row_idx_q);
      launch_next.ctrl.tag.first = pass.first;
      launch_next.ctrl.tag.last = pass.last && row_last;
      launch_next.ctrl.a_scale = pass.a_scaled ? scale : {BLOCKS_MAX{SCALE_ONE}};
      for (int k = 0; k < ROWS; k++) begin
        if (fp4) begin
          launch_next.data[k][3:0] = (DIM_W'(2 * k) < pass.k_valid) ? row_bytes[k][3:0] : 4'h0;
          launch_next.data[k][7:4] = (DIM_W'(2 * k + 1) < pass.k_valid) ? row_bytes[k][7:4] : 4'h0;
        end else begin
          launch_next.data[k] = (DIM_W'(k) < pass.k_valid) ? row_bytes[k] : 8'h00;
        end
        if (split) begin
          split_next[k] = (DIM_W'(ROWS + k) < pass.k_valid) ? row_bytes[(ROWS+k)%LINE_BYTES] : 8'h00;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= '0;
      split_q  <= '0;
    end else begin
      launch_q <= launch_next;
      split_q  <= split_next;
    end
  end

  assign launch_row = launch_q;
  assign launch_split_data = split_q;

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
      if (go || (hist_q != '0)) begin
        hist_q <= {hist_q[HIST-2:0], go};
      end
      if (go != hist_q[HIST-1]) begin
        window_q <= go ? window_q + 1'b1 : window_q - 1'b1;
      end
    end
  end

endmodule
