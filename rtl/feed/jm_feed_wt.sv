module jm_feed_wt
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
    input  logic     pass_bank_free,
    // addresses and strides belong to the reader
    /* verilator lint_off UNUSEDSIGNAL */
    input  jm_pass_t pass,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     pass_done,

    input  logic                                          line_valid,
    output logic                                          line_pop,
    input  logic          [jm_cfg#(BUILD)::LINE_BITS-1:0] line_data,
    input  jm_feed_meta_t                                 line_meta,

    input  logic                                        tile_valid,
    output logic                                        tile_free,
    output logic [$clog2(jm_array_dim(BUILD))-1:0]      tile_row,
    input  logic [        jm_array_dim(BUILD)-1:0][7:0] tile_data,

    input logic launch_go,
    input logic launch_bank,
    input logic launch_split,

    output jm_cfg#(BUILD)::wt_row_t  feed_array_wt,
    output jm_cfg#(BUILD)::b_scale_t feed_colred_bscale
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned HALF_COLS = COLS / 2;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned DIM_W = 17;
  localparam bit SMALL = (BUILD == JM_BUILD_SMALL);
  localparam int unsigned EARLY = COLS / 2;
  localparam int unsigned AGE_W = $clog2(EARLY + 1);
  localparam int unsigned WT_BANKS = 2;

  typedef cfg::wt_row_t wt_row_t;
  typedef cfg::b_scale_t b_scale_t;
  typedef logic [LINE_BYTES-1:0][7:0] line_t;
  typedef logic [COLS-1:0][BLOCKS_MAX-1:0][7:0] scales_t;

  logic     [ ROW_IDX_W-1:0]      row_q;
  logic                           hold_q;
  line_t                          hold_data_q;
  logic     [     DIM_W-1:0]      item_q;
  scales_t                        scale_q;
  wt_row_t                        wt_q;
  b_scale_t                       bscale_q;

  logic                           fp4;
  logic                           split;
  logic                           trans;
  logic                           plain_line;
  logic                           fp8_write;
  logic     [     DIM_W-1:0]      scale_items;
  logic                           scales_done;
  logic     [     DIM_W-1:0]      first_idx;
  logic     [     DIM_W-1:0]      second_idx;
  logic                           first_live;
  logic                           second_live;
  logic                           paired;
  logic                           have_first;
  logic                           rules_ok;
  logic                           go;
  logic                           row_last;
  logic                           hold_load;

  logic                           pick_line_valid;
  logic                           pick_line_pop;
  logic                           pick_out_valid;
  logic     [BLOCKS_MAX-1:0][7:0] pick_scale;
  // the writer counts its groups itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           pick_pass_done;
  /* verilator lint_on UNUSEDSIGNAL */

  line_t                          first_line;
  line_t                          second_line;
  logic     [      COLS-1:0]      n_mask;
  wt_row_t                        wt_next;

  assign fp4 = feed_is_fp4(pass.b_fmt);
  assign split = feed_split(BUILD, pass.a_fmt, pass.b_fmt);
  assign fp8_write = SMALL && feed_is_fp8(pass.b_fmt);
  assign paired = fp4 || split;
  assign trans = pass.b_trans;

  // lines of a transposed pass belong to the column buffer
  assign plain_line = line_valid && !line_meta.trans;

  // B scales come first in the line stream of a pass
  assign scale_items = pass.b_scaled ? pass.n_valid : '0;
  assign scales_done = (item_q == scale_items);
  assign pick_line_valid = pass_valid && !scales_done && plain_line;

  jm_feed_pick #(
      .BUILD(BUILD)
  ) u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .pass_scale_addr  (pass.b_scale_addr),
      .pass_scale_stride(pass.scale_stride),
      .pass_scale_items (pass_valid && !scales_done ? scale_items : '0),
      .pass_scale_count (feed_blocks(pass.k_valid)),
      .pass_scale_keep  (!pass.first),
      .line_valid       (pick_line_valid),
      .line_pop         (pick_line_pop),
      .line_data        (line_data),
      .out_valid        (pick_out_valid),
      .out_ready        (1'b1),
      .out_scale        (pick_scale),
      .pass_done        (pick_pass_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q <= '0;
    end else if (flush || pass_done) begin
      item_q <= '0;
    end else if (pick_out_valid) begin
      item_q <= item_q + 1'b1;
    end
  end

  // scales of the pass, one where none was read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= {(COLS * BLOCKS_MAX) {SCALE_ONE}};
    end else if (flush || (go && (row_q == '0))) begin
      scale_q <= {(COLS * BLOCKS_MAX) {SCALE_ONE}};
    end else if (pick_out_valid) begin
      scale_q[item_q[$clog2(COLS)-1:0]] <= pick_scale;
    end
  end

  // array row r takes B row r, rows 2r and 2r + 1 at FP4, rows r and r + R when split
  always_comb begin
    if (fp4) begin
      first_idx  = DIM_W'({row_q, 1'b0});
      second_idx = DIM_W'({row_q, 1'b1});
    end else begin
      first_idx  = DIM_W'(row_q);
      second_idx = DIM_W'(row_q) + DIM_W'(ROWS);
    end
  end

  assign first_live = paired && (first_idx < pass.k_valid);
  assign second_live = paired ? (second_idx < pass.k_valid) : (DIM_W'(row_q) < pass.k_valid);
  assign have_first = !first_live || hold_q;
  assign hold_load = pass_valid && !trans && scales_done && !have_first && plain_line && !flush;
  assign row_last = (row_q == ROW_IDX_W'(ROWS - 1));

  assign go = pass_valid && scales_done
      && (trans ? tile_valid : (have_first && (!second_live || plain_line)))
      && pass_bank_free && rules_ok && !flush;
  assign pass_done = go && row_last;
  assign line_pop = hold_load || (go && !trans && second_live) || pick_line_pop;
  assign tile_free = go && trans && row_last;
  assign tile_row = row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q  <= '0;
      hold_q <= 1'b0;
    end else if (flush) begin
      row_q  <= '0;
      hold_q <= 1'b0;
    end else begin
      if (go) begin
        row_q <= row_last ? '0 : row_q + 1'b1;
      end
      if (hold_load) begin
        hold_q <= 1'b1;
      end else if (go) begin
        hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_data_q <= line_data;
    end
  end

  // every row of a pass sits at the same offset in its line
  assign first_line  = hold_data_q >> {pass.b_addr[LINE_OFS_W-1:3], 6'd0};
  assign second_line = line_data >> {pass.b_addr[LINE_OFS_W-1:3], 6'd0};

  always_comb begin
    for (int n = 0; n < COLS; n++) begin
      n_mask[n] = (DIM_W'(n) < pass.n_valid);
    end
  end

  always_comb begin
    wt_next = '0;
    if (go) begin
      wt_next.valid = 1'b1;
      wt_next.bank  = pass_bank;
      wt_next.row   = row_q;
      wt_next.b_fmt = pass.b_fmt;
      for (int n = 0; n < COLS; n++) begin
        if (trans && fp4) begin
          wt_next.data[n][3:0] = (first_live && n_mask[n]) ? tile_data[n][3:0] : 4'h0;
          wt_next.data[n][7:4] = (second_live && n_mask[n]) ? tile_data[n][7:4] : 4'h0;
        end else if (trans && split && (n >= HALF_COLS)) begin
          wt_next.data[n] = (second_live && n_mask[n-HALF_COLS]) ? tile_data[n] : 8'h00;
        end else if (trans && split) begin
          wt_next.data[n] = (first_live && n_mask[n]) ? tile_data[n] : 8'h00;
        end else if (trans) begin
          wt_next.data[n] = (second_live && n_mask[n]) ? tile_data[n] : 8'h00;
        end else if (fp4) begin
          wt_next.data[n][3:0] = (first_live && n_mask[n]) ? first_line[n/2][4*(n%2)+:4] : 4'h0;
          wt_next.data[n][7:4] = (second_live && n_mask[n]) ? second_line[n/2][4*(n%2)+:4] : 4'h0;
        end else if (split && (n >= HALF_COLS)) begin
          wt_next.data[n] = (second_live && n_mask[n-HALF_COLS]) ? second_line[n-HALF_COLS] : 8'h00;
        end else if (split) begin
          wt_next.data[n] = (first_live && n_mask[n]) ? first_line[n] : 8'h00;
        end else begin
          wt_next.data[n] = (second_live && n_mask[n]) ? second_line[n] : 8'h00;
        end
      end
    end
  end

  // small build FP8 weights reach the right half eight cycles early, so they
  // wait for the last unsplit row of their bank and for other writes to the row
  if (SMALL) begin : g_split_rules
    logic [WT_BANKS-1:0][AGE_W-1:0] unsplit_age_q;
    logic [EARLY-1:0] plain_valid_q;
    logic [EARLY-1:0][ROW_IDX_W-1:0] plain_row_q;

    for (genvar bank = 0; bank < WT_BANKS; bank++) begin : g_bank
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          unsplit_age_q[bank] <= AGE_W'(EARLY);
        end else if (launch_go && (launch_bank == 1'(bank)) && !launch_split) begin
          unsplit_age_q[bank] <= '0;
        end else if (unsplit_age_q[bank] != AGE_W'(EARLY)) begin
          unsplit_age_q[bank] <= unsplit_age_q[bank] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plain_valid_q <= '0;
        plain_row_q   <= '0;
      end else begin
        plain_valid_q <= {plain_valid_q[EARLY-2:0], go && !fp8_write};
        plain_row_q   <= {plain_row_q[EARLY-2:0], row_q};
      end
    end

    assign rules_ok = !fp8_write || ((unsplit_age_q[pass_bank] >= AGE_W'(EARLY - 1))
        && !(plain_valid_q[EARLY-1] && (plain_row_q[EARLY-1] == row_q)));
  end else begin : g_no_split_rules
    assign rules_ok = 1'b1;
  end

  // scales are presented with the first row so that they follow the weight bank rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_q     <= '0;
      bscale_q <= '0;
    end else begin
      wt_q <= wt_next;
      if ((go && (row_q == '0)) || bscale_q.valid) begin
        bscale_q.valid <= go && (row_q == '0);
      end
      if (go && (row_q == '0)) begin
        bscale_q.bank  <= pass_bank;
        bscale_q.scale <= scale_q;
      end
    end
  end

  assign feed_array_wt = wt_q;
  assign feed_colred_bscale = bscale_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_launch;
  assign unused_launch = ^{launch_go, launch_bank, launch_split, fp8_write, line_meta.scale,
                           line_meta.offset};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
