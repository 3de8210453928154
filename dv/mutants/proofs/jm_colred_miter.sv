module jm_colred_miter
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_SMALL
) (
    input logic clk,
    input logic rst_n,

    input jm_cfg#(BUILD)::psum_t [jm_cfg#(BUILD)::COLS-1:0] array_colred_psum,
    input jm_cfg#(BUILD)::b_scale_t feed_colred_bscale
);

  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned COMMIT_STAGES = COLS / 2 + 1 + COLS;
  localparam int unsigned GROUPS = (COLS + 7) / 8;

  // the column outputs stay open, because jm_colred_col_miter compares the columns
  jm_colred #(
      .BUILD(BUILD)
  ) u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .array_colred_psum (array_colred_psum),
      .feed_colred_bscale(feed_colred_bscale),
      .colred_acc_upd    ()
  );

  jm_colred_mutant #(
      .BUILD(BUILD)
  ) u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .array_colred_psum (array_colred_psum),
      .feed_colred_bscale(feed_colred_bscale),
      .colred_acc_upd    ()
  );

  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_n);
      assume (u_gold.scale_s1 == u_gate.scale_s1);
    end
  end

  // every column input agrees, except a commit bank beside a commit valid of 0
  always_comb begin
    assert (u_gold.scale_s1 == u_gate.scale_s1);
    for (int group = 0; group < GROUPS; group++) begin
      assert (u_gold.scale_valid_s1[group] == u_gate.scale_valid_s1[group]);
      assert (u_gold.scale_bank_s1[group] == u_gate.scale_bank_s1[group]);
    end
    for (int stage = 1; stage < COMMIT_STAGES; stage++) begin
      assert (u_gold.commit_valid[stage] == u_gate.commit_valid[stage]);
      if (u_gold.commit_valid[stage]) begin
        assert (u_gold.commit_bank[stage] == u_gate.commit_bank[stage]);
      end
    end
  end

endmodule
