module jm_pe_array_chk
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input jm_cfg#(BUILD)::act_elem_t [jm_cfg#(BUILD)::ROWS-1:0] feed_array_act,
    input jm_cfg#(BUILD)::row_tag_t feed_array_tag,
    input jm_cfg#(BUILD)::wt_row_t feed_array_wt,
    input jm_cfg#(BUILD)::psum_t [jm_cfg#(BUILD)::COLS-1:0] array_colred_psum,

    // every PE's activation input and output
    input jm_array_pkg::jm_pe_act_t [jm_cfg#(BUILD)::COLS-1:0][jm_cfg#(BUILD)::ROWS-1:0] col_act_in,
    input jm_array_pkg::jm_pe_act_t [jm_cfg#(BUILD)::COLS-1:0][jm_cfg#(BUILD)::ROWS-1:0] col_act_out
);

  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned HALF = ROWS / 2;
  localparam int unsigned LAT = HALF + 1;
  localparam bit SPLIT = (BUILD == JM_BUILD_SMALL);
  localparam int unsigned SPLIT_COL = COLS / 2;
  localparam int unsigned SETTLE = LAT + COLS + 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  typedef struct packed {
    logic valid;
    logic bank;
    jm_tag_t tag;
    logic [BLOCKS_MAX-1:0][7:0] a_scale;
  } ctrl_t;

  function automatic ctrl_t launch_ctrl(jm_cfg#(BUILD)::row_tag_t row);
    ctrl_t ctrl;
    ctrl = '0;
    if (row.valid) begin
      ctrl = '{valid: 1'b1, bank: row.bank, tag: row.tag, a_scale: row.a_scale};
    end
    return ctrl;
  endfunction

  function automatic ctrl_t psum_ctrl(jm_cfg#(BUILD)::psum_t psum);
    return '{valid: psum.valid, bank: psum.bank, tag: psum.tag, a_scale: psum.a_scale};
  endfunction

  function automatic logic split_row(ctrl_t ctrl);
    return SPLIT && ctrl.valid && (ctrl.tag.a_fmt inside {FMT_E4M3, FMT_E5M2})
        && (ctrl.tag.b_fmt inside {FMT_E4M3, FMT_E5M2});
  endfunction

  // pipeline contents are defined once every stage has seen a row since reset
  logic [SETTLE_W-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == SETTLE_W'(SETTLE));

  // launches, entry i is the launch of i + 1 cycles ago
  ctrl_t [LAT-1:0] launch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= '0;
    end else begin
      launch_q <= {launch_q[LAT-2:0], launch_ctrl(feed_array_tag)};
    end
  end

  // control of every column one cycle ago
  ctrl_t [COLS-1:0] col_ctrl;
  ctrl_t [COLS-1:0] col_ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_ctrl_q <= '0;
    end else begin
      col_ctrl_q <= col_ctrl;
    end
  end

  for (genvar col = 0; col < COLS; col++) begin : g_col
    assign col_ctrl[col] = psum_ctrl(array_colred_psum[col]);

    // invalid rows leave the middle as zeros
    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        !array_colred_psum[col].valid |-> array_colred_psum[col].upper == '0
        && array_colred_psum[col].lower == '0 && col_ctrl[col] == '0)
    else $error("column %0d carries data on an invalid row", col);

    if (col == 0) begin : g_first
      assert property (@(posedge clk) disable iff (!rst_n || !settled)
          col_ctrl[0] == launch_q[LAT-1])
      else $error("column 0 control is not the launch of %0d cycles ago", LAT);
    end else if (SPLIT && col == SPLIT_COL) begin : g_split
      logic split_here;
      logic split_left;

      assign split_here = split_row(col_ctrl[0]);
      assign split_left = split_row(col_ctrl_q[col-1]);

      // a split row appears here with column 0, any other row one cycle after column n - 1
      assert property (@(posedge clk) disable iff (!rst_n || !settled)
          split_here |-> col_ctrl[col] == col_ctrl[0])
      else $error("split row missing from column %0d", col);

      assert property (@(posedge clk) disable iff (!rst_n || !settled)
          !split_here && !split_left |-> col_ctrl[col] == col_ctrl_q[col-1])
      else $error("column %0d does not lag column %0d by one cycle", col, col - 1);

      assert property (@(posedge clk) disable iff (!rst_n || !settled)
          !split_here && split_left |-> !col_ctrl[col].valid)
      else $error("split row carried from column %0d into column %0d", col - 1, col);

      // a split row must not meet an unsplit row launched eight cycles earlier
      assert property (@(posedge clk) disable iff (!rst_n || !settled)
          split_here |-> !col_ctrl_q[col-1].valid || split_left)
      else $error("split row collides with an unsplit row in column %0d", col);
    end else begin : g_next
      assert property (@(posedge clk) disable iff (!rst_n || !settled)
          col_ctrl[col] == col_ctrl_q[col-1])
      else $error("column %0d does not lag column %0d by one cycle", col, col - 1);
    end
  end

  // small build FP8 weights land in columns C/2 and up eight cycles earlier than other weights
  if (SPLIT) begin : g_split_writes
    localparam int unsigned EARLY = SPLIT_COL;
    localparam int unsigned AGE_W = $clog2(EARLY + 1);

    logic split_write;
    logic [1:0][AGE_W-1:0] unsplit_age_q;
    logic [EARLY-1:0] plain_valid_q;
    logic [EARLY-1:0][$bits(feed_array_wt.row)-1:0] plain_row_q;

    assign split_write = feed_array_wt.valid && (feed_array_wt.b_fmt inside {FMT_E4M3, FMT_E5M2});

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          unsplit_age_q[bank] <= AGE_W'(EARLY);
        end else if (feed_array_tag.valid && feed_array_tag.bank == 1'(bank) && !split_row(
                launch_ctrl(feed_array_tag)
            )) begin
          unsplit_age_q[bank] <= '0;
        end else if (unsplit_age_q[bank] != AGE_W'(EARLY)) begin
          unsplit_age_q[bank] <= unsplit_age_q[bank] + 1'b1;
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n)
          split_write && feed_array_wt.bank == 1'(bank)
          |-> unsplit_age_q[bank] >= AGE_W'(EARLY - 1))
      else
        $error("FP8 weights written to bank %0d within %0d cycles of an unsplit row", bank, EARLY);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plain_valid_q <= '0;
        plain_row_q   <= '0;
      end else begin
        plain_valid_q <= {plain_valid_q[EARLY-2:0], feed_array_wt.valid && !split_write};
        plain_row_q   <= {plain_row_q[EARLY-2:0], feed_array_wt.row};
      end
    end

    // both writes would reach the same PE in the same cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        split_write |-> !(plain_valid_q[EARLY-1] && plain_row_q[EARLY-1] == feed_array_wt.row))
    else
      $error("FP8 weight write to row %0d meets an earlier write to that row", feed_array_wt.row);
  end

  // The activation valid flops are checked from the first cycle after reset, without the settle
  // window, because a valid that appears from reset adds a product to a row nobody launched.
  logic [COLS-1:0][ROWS-1:0] act_valid_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_in_q <= '0;
    end else begin
      for (int col = 0; col < COLS; col++) begin
        for (int row = 0; row < ROWS; row++) begin
          act_valid_in_q[col][row] <= col_act_in[col][row].valid;
        end
      end
    end
  end

  for (genvar col = 0; col < COLS; col++) begin : g_act_col
    logic [ROWS-1:0] act_valid_out;

    for (genvar row = 0; row < ROWS; row++) begin : g_act_row
      assign act_valid_out[row] = col_act_out[col][row].valid;
    end

    assert property (@(posedge clk) disable iff (!rst_n) act_valid_out == act_valid_in_q[col])
    else $error("activation valid of column %0d is not its input of one cycle ago", col);
  end

  // feeder skew, row k sees its launch d(k) cycles later
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam int unsigned DELAY = (row < HALF) ? row : ROWS - 1 - row;

    ctrl_t launch;

    if (DELAY == 0) begin : g_direct
      assign launch = launch_ctrl(feed_array_tag);
    end else begin : g_delayed
      assign launch = launch_q[DELAY-1];
    end

    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        feed_array_act[row].valid == launch.valid && (!launch.valid
        || (feed_array_act[row].bank == launch.bank
        && feed_array_act[row].a_fmt == launch.tag.a_fmt
        && feed_array_act[row].b_fmt == launch.tag.b_fmt)))
    else $error("row %0d element is not its launch of %0d cycles ago", row, DELAY);
  end

endmodule
