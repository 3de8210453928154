module jm_feed_pick_m70
  import jm_pkg::*;
  import jm_feed_pkg::*;
#(
    parameter jm_build_e   BUILD = JM_BUILD_SMALL,
    parameter int unsigned DIM_W = 17
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [SPAD_ADDR_W-1:0] pass_scale_addr,
    input logic [           16:0] pass_scale_stride,
    input logic [      DIM_W-1:0] pass_scale_items,
    input logic [            2:0] pass_scale_count,
    input logic                   pass_scale_keep,

    input logic                                   line_valid,
    input logic [8*jm_spad_line_bytes(BUILD)-1:0] line_data,
    input logic                                   out_ready
);

  logic gold_line_pop;
  logic gate_line_pop;
  logic gold_out_valid;
  logic gate_out_valid;
  logic [BLOCKS_MAX-1:0][7:0] gold_out_scale;
  logic [BLOCKS_MAX-1:0][7:0] gate_out_scale;
  logic gold_pass_done;
  logic gate_pass_done;

  jm_feed_pick #(
      .BUILD(BUILD),
      .DIM_W(DIM_W)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .pass_scale_addr  (pass_scale_addr),
      .pass_scale_stride(pass_scale_stride),
      .pass_scale_items (pass_scale_items),
      .pass_scale_count (pass_scale_count),
      .pass_scale_keep  (pass_scale_keep),
      .line_valid       (line_valid),
      .line_pop         (gold_line_pop),
      .line_data        (line_data),
      .out_valid        (gold_out_valid),
      .out_ready        (out_ready),
      .out_scale        (gold_out_scale),
      .pass_done        (gold_pass_done)
  );

  jm_feed_pick_mutant #(
      .BUILD(BUILD),
      .DIM_W(DIM_W)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .pass_scale_addr  (pass_scale_addr),
      .pass_scale_stride(pass_scale_stride),
      .pass_scale_items (pass_scale_items),
      .pass_scale_count (pass_scale_count),
      .pass_scale_keep  (pass_scale_keep),
      .line_valid       (line_valid),
      .line_pop         (gate_line_pop),
      .line_data        (line_data),
      .out_valid        (gate_out_valid),
      .out_ready        (out_ready),
      .out_scale        (gate_out_scale),
      .pass_done        (gate_pass_done)
  );

  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  // both sides start from reset with the same line buffers
  always_comb begin
    if (initial_q) begin
      assume (!rst_n);
      assume (u_gold.cur_data_q == u_gate.cur_data_q);
      assume (u_gold.prev_data_q == u_gate.prev_data_q);
    end
  end

  always_comb begin
    assert (gold_line_pop == gate_line_pop);
    assert (gold_out_valid == gate_out_valid);
    assert (gold_out_scale == gate_out_scale);
    assert (gold_pass_done == gate_pass_done);

    // every register agrees except prev_valid_q, which may differ only while cur_valid_q is low
    assert (u_gold.item_q == u_gate.item_q);
    assert (u_gold.ofs_q == u_gate.ofs_q);
    assert (u_gold.group_valid_q == u_gate.group_valid_q);
    assert (u_gold.group_q == u_gate.group_q);
    assert (u_gold.stale_q == u_gate.stale_q);
    assert (u_gold.cur_valid_q == u_gate.cur_valid_q);
    assert (u_gold.cur_line_q == u_gate.cur_line_q);
    assert (u_gold.prev_line_q == u_gate.prev_line_q);
    assert (u_gold.cur_data_q == u_gate.cur_data_q);
    assert (u_gold.prev_data_q == u_gate.prev_data_q);
    if (u_gold.prev_valid_q != u_gate.prev_valid_q) begin
      assert (!u_gold.prev_valid_q && !u_gate.cur_valid_q);
    end
  end

endmodule
