module jm_seq_chk
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_eng_abort,

    input logic     seq_cmd_done_valid,
    input logic     seq_dma_desc_valid,
    input logic     seq_feed_pass_valid,
    input logic     seq_feed_pass_ready,
    input jm_pass_t seq_feed_pass,

    input logic                  seq_acc_take_valid,
    input logic                  seq_acc_take_half,
    input logic [ACC_HALVES-1:0] acc_seq_owned,

    input logic      seq_acc_drain_valid,
    input logic      seq_acc_drain_ready,
    input jm_drain_t seq_acc_drain,
    input logic      seq_vpu_drain_valid,
    input logic      seq_vpu_drain_ready,
    input jm_drain_t seq_vpu_drain
);

  logic have_take_q;
  logic take_half_q;
  logic tile_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_take_q <= 1'b0;
      take_half_q <= 1'b0;
    end else if (seq_acc_take_valid) begin
      have_take_q <= 1'b1;
      take_half_q <= seq_acc_take_half;
    end
  end

  // a tile is live from its take until its last pass is handed over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_live_q <= 1'b0;
    end else if (cmd_eng_abort) begin
      tile_live_q <= 1'b0;
    end else if (seq_acc_take_valid) begin
      tile_live_q <= 1'b1;
    end else if (seq_feed_pass_valid && seq_feed_pass_ready && seq_feed_pass.last) begin
      tile_live_q <= 1'b0;
    end
  end

  // handshakes hold until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_feed_pass_valid && !seq_feed_pass_ready && !cmd_eng_abort) |=> (cmd_eng_abort
      || (seq_feed_pass_valid && $stable(
      seq_feed_pass
  ))))
  else $error("pass changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_acc_drain_valid && !seq_acc_drain_ready && !cmd_eng_abort) |=> (cmd_eng_abort
      || (seq_acc_drain_valid && $stable(
      seq_acc_drain
  ))))
  else $error("accumulator drain changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_vpu_drain_valid && !seq_vpu_drain_ready && !cmd_eng_abort) |=> (cmd_eng_abort
      || (seq_vpu_drain_valid && $stable(
      seq_vpu_drain
  ))))
  else $error("post-processor drain changed while waiting");

  // halves taken free and in alternation
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_acc_take_valid |-> !acc_seq_owned[seq_acc_take_half])
  else $error("accumulator half taken while owned");

  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_acc_take_valid && have_take_q) |-> (seq_acc_take_half != take_half_q))
  else $error("accumulator halves do not alternate");

  assert property (@(posedge clk) disable iff (!rst_n)
      seq_feed_pass_valid |-> (tile_live_q && (seq_feed_pass.half == take_half_q)))
  else $error("pass outside a taken tile");

  assert property (@(posedge clk) disable iff (!rst_n) seq_acc_take_valid |-> !tile_live_q)
  else $error("take inside a live tile");

  // nothing reported or started while aborting
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_eng_abort |-> !(seq_cmd_done_valid || seq_acc_take_valid || seq_feed_pass_valid
      || seq_acc_drain_valid || seq_vpu_drain_valid));

  assert property (@(posedge clk) disable iff (!rst_n) cmd_eng_abort |-> !seq_dma_desc_valid)
  else $error("prefetch or store requested while aborting");

endmodule
