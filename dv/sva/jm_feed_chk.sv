module jm_feed_chk
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_eng_abort,

    input logic     seq_feed_pass_valid,
    input logic     seq_feed_pass_ready,
    input jm_pass_t seq_feed_pass,
    input logic     feed_seq_idle,
    input logic     wt_loaded,

    input jm_cfg#(BUILD)::row_tag_t feed_array_tag,
    input jm_cfg#(BUILD)::wt_row_t  feed_array_wt,
    input jm_cfg#(BUILD)::b_scale_t feed_colred_bscale,
    input logic                     feed_regs_row_launch
);

  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned WT_BANKS = 2;

  logic                           row_valid;
  logic                           row_start;
  logic                           pass_start;
  logic                           tile_open_q;
  logic                           tile_half_q;
  logic                           have_prev_q;
  logic [ACC_ROW_W-1:0]           prev_row_q;
  logic                           prev_first_q;
  logic                           prev_bank_q;
  logic [ WT_BANKS-1:0]           dirty_q;
  logic [ WT_BANKS-1:0][ROWS-1:0] written_q;
  logic [ WT_BANKS-1:0]           write_bank;

  assign row_valid  = feed_array_tag.valid;
  assign row_start  = row_valid && feed_array_tag.tag.first && (feed_array_tag.tag.row == '0);
  assign pass_start = row_valid && (feed_array_tag.tag.row == '0);

  // tile and pass order seen at the array edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_open_q  <= 1'b0;
      tile_half_q  <= 1'b0;
      have_prev_q  <= 1'b0;
      prev_row_q   <= '0;
      prev_first_q <= 1'b0;
      prev_bank_q  <= 1'b0;
    end else if (cmd_eng_abort) begin
      tile_open_q <= 1'b0;
      have_prev_q <= 1'b0;
    end else if (row_valid) begin
      tile_open_q  <= !feed_array_tag.tag.last;
      tile_half_q  <= feed_array_tag.tag.half;
      have_prev_q  <= 1'b1;
      prev_row_q   <= feed_array_tag.tag.row;
      prev_first_q <= feed_array_tag.tag.first;
      prev_bank_q  <= feed_array_tag.bank;
    end
  end

  // a tile opens with row 0 of a first pass and closes with its one last marker
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort) row_start |-> !tile_open_q)
  else $error("tile started before the last marker of the previous tile");

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      (row_valid && !row_start) |-> tile_open_q)
  else $error("row outside an open tile");

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      (row_valid && tile_open_q) |-> (feed_array_tag.tag.half == tile_half_q))
  else $error("accumulator half changed inside a tile");

  // rows of a pass in order, one bank and one first marker per pass
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      (row_valid && !pass_start) |-> (have_prev_q && (feed_array_tag.tag.row == prev_row_q + 1'b1)
      && (feed_array_tag.tag.first == prev_first_q) && (feed_array_tag.bank == prev_bank_q)))
  else $error("row out of order within its pass");

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      (pass_start && tile_open_q) |-> !feed_array_tag.tag.first)
  else $error("later pass of a tile marked first");

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      (pass_start && have_prev_q) |-> (feed_array_tag.bank != prev_bank_q))
  else $error("weight banks do not alternate by pass");

  // invalid rows carry nothing
  assert property (@(posedge clk) disable iff (!rst_n) !row_valid |-> (feed_array_tag == '0))
  else $error("invalid row with a nonzero tag");

  assert property (@(posedge clk) disable iff (!rst_n) feed_regs_row_launch == row_valid);

  // B scales go with row 0 of a weight load, into the same bank
  assert property (@(posedge clk) disable iff (!rst_n) feed_colred_bscale.valid |->
      (feed_array_wt.valid && (feed_array_wt.row == '0)
      && (feed_array_wt.bank == feed_colred_bscale.bank)))
  else $error("B scales presented apart from row 0 of their weight load");

  // each weight row is written once before row 0 of its pass and not again
  // until the pass has launched
  always_comb begin
    for (int b = 0; b < WT_BANKS; b++) begin
      write_bank[b] = feed_array_wt.valid && (feed_array_wt.bank == b[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q   <= '0;
      written_q <= '0;
    end else if (cmd_eng_abort) begin
      dirty_q   <= '0;
      written_q <= '0;
    end else begin
      for (int b = 0; b < WT_BANKS; b++) begin
        if (pass_start && (feed_array_tag.bank == b[0])) begin
          dirty_q[b]   <= write_bank[b];
          written_q[b] <= '0;
        end else if (write_bank[b]) begin
          dirty_q[b] <= 1'b1;
        end
        if (write_bank[b]) begin
          written_q[b][feed_array_wt.row] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      (row_valid && !pass_start) |-> !dirty_q[feed_array_tag.bank])
  else $error("weight bank %0d written while its pass was launching", feed_array_tag.bank);

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      pass_start |-> (&written_q[feed_array_tag.bank]))
  else $error("pass launched before its weight tile was complete");

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      feed_array_wt.valid |-> !written_q[feed_array_wt.bank][feed_array_wt.row])
  else $error("weight row written twice for one pass");

  // The idle output leaves out the registered load event. The event is set the cycle after the
  // last weight write of a pass, and that pass cannot finish launching before then.
  assert property (@(posedge clk) disable iff (!rst_n) feed_seq_idle |-> !wt_loaded)
  else $error("feeder idle with a weight-loaded event pending");

  // pass geometry the feeder relies on
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_feed_pass_valid && seq_feed_pass_ready) |-> ((seq_feed_pass.rows != '0)
      && (seq_feed_pass.rows <= 10'(ACC_HALF_ROWS)) && (seq_feed_pass.k_valid != '0)
      && (seq_feed_pass.k_valid <= 17'(2 * ROWS)) && (seq_feed_pass.n_valid != '0)
      && (seq_feed_pass.n_valid <= 17'(ROWS))))
  else $error("pass with empty or oversized geometry");

endmodule
