module jm_colred_col_miter
  import jm_pkg::*;
  import jm_array_pkg::*;
#(
    parameter jm_build_e   BUILD = JM_BUILD_SMALL,
    parameter int unsigned COL   = 0
) (
    input logic clk,
    input logic rst_n,

    input jm_cfg#(BUILD)::psum_t array_colred_psum,
    input jm_lane_t              array_colred_pair_upper,
    input jm_lane_t              array_colred_pair_lower,

    input logic                       feed_colred_scale_valid,
    input logic                       feed_colred_scale_bank,
    input logic [BLOCKS_MAX-1:0][7:0] feed_colred_scale,

    input logic colred_col_commit_valid,
    input logic colred_col_commit_bank,
    input logic gate_commit_bank
);

  typedef jm_cfg#(BUILD) cfg;

  localparam bit LARGE = (BUILD == JM_BUILD_LARGE);
  localparam int unsigned BLOCKS = LARGE ? BLOCKS_MAX : 1;
  localparam int unsigned STAGES = 5;

  cfg::acc_upd_t gold_acc_upd;
  cfg::acc_upd_t gate_acc_upd;

  jm_colred_col #(
      .BUILD(BUILD),
      .COL  (COL)
  ) u_gold (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .array_colred_psum      (array_colred_psum),
      .array_colred_pair_upper(array_colred_pair_upper),
      .array_colred_pair_lower(array_colred_pair_lower),
      .feed_colred_scale_valid(feed_colred_scale_valid),
      .feed_colred_scale_bank (feed_colred_scale_bank),
      .feed_colred_scale      (feed_colred_scale),
      .colred_col_commit_valid(colred_col_commit_valid),
      .colred_col_commit_bank (colred_col_commit_bank),
      .colred_acc_upd         (gold_acc_upd)
  );

  jm_colred_col_mutant #(
      .BUILD(BUILD),
      .COL  (COL)
  ) u_gate (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .array_colred_psum      (array_colred_psum),
      .array_colred_pair_upper(array_colred_pair_upper),
      .array_colred_pair_lower(array_colred_pair_lower),
      .feed_colred_scale_valid(feed_colred_scale_valid),
      .feed_colred_scale_bank (feed_colred_scale_bank),
      .feed_colred_scale      (feed_colred_scale),
      .colred_col_commit_valid(colred_col_commit_valid),
      .colred_col_commit_bank (gate_commit_bank),
      .colred_acc_upd         (gate_acc_upd)
  );

  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  // registers outside the rounding, equal on both sides at every cycle
  logic same_scales;
  logic same_stage_one;
  logic same_stage_two;
  logic same_delay;
  logic same_narrow;

  always_comb begin
    same_scales = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      same_scales &= (u_gold.scale_pending_q[bank] == u_gate.scale_pending_q[bank]);
      same_scales &= (u_gold.scale_active_q[bank] == u_gate.scale_active_q[bank]);
    end
    same_stage_one = (u_gold.valid_s1 == u_gate.valid_s1) && (u_gold.ctrl_s1 == u_gate.ctrl_s1)
        && (u_gold.split_s1 == u_gate.split_s1)
        && (u_gold.wide_value_s1 == u_gate.wide_value_s1)
        && (u_gold.exponent_s1 == u_gate.exponent_s1)
        && (u_gold.special_s1 == u_gate.special_s1)
        && (u_gold.pair_value_s1 == u_gate.pair_value_s1)
        && (u_gold.pair_special_s1 == u_gate.pair_special_s1);
    same_stage_two = (u_gold.valid_s2 == u_gate.valid_s2) && (u_gold.ctrl_s2 == u_gate.ctrl_s2)
        && (u_gold.wide_value_s2 == u_gate.wide_value_s2)
        && (u_gold.exponent_s2 == u_gate.exponent_s2)
        && (u_gold.special_s2 == u_gate.special_s2);
    same_delay = 1'b1;
    for (int stage = 0; stage < STAGES; stage++) begin
      same_delay &= (u_gold.valid_q[stage] == u_gate.valid_q[stage]);
      same_delay &= (u_gold.ctrl_q[stage] == u_gate.ctrl_q[stage]);
      same_delay &= (u_gold.int_sum_q[stage] == u_gate.int_sum_q[stage]);
    end
  end

  if (LARGE) begin : g_narrow
    assign same_narrow = (u_gold.g_narrow.narrow_value_s1 == u_gate.g_narrow.narrow_value_s1)
        && (u_gold.g_narrow.narrow_value_s2 == u_gate.g_narrow.narrow_value_s2);
  end else begin : g_no_narrow
    assign same_narrow = 1'b1;
  end

  // the mutant's commit bank may differ only while no commit is valid
  always_comb begin
    if (colred_col_commit_valid) begin
      assume (gate_commit_bank == colred_col_commit_bank);
    end
  end

  // both sides start from reset with the same register contents
  always_comb begin
    if (initial_q) begin
      assume (!rst_n);
      assume (same_scales && same_stage_one && same_stage_two && same_delay && same_narrow);
    end
    assert (gold_acc_upd == gate_acc_upd);
    assert (same_scales);
    assert (same_stage_one);
    assert (same_stage_two);
    assert (same_delay);
    assert (same_narrow);
  end

  // the rounding of the clean side is valid exactly where the column's delay line holds a float
  // row, the mutant's is valid there too, and both hold the same data in those stages
  for (genvar block = 0; block < BLOCKS; block++) begin : g_round
    always_comb begin
      if (initial_q) begin
        assume (u_gold.g_round[block].u_round.result_s7 == u_gate.g_round[block].u_round.result_s7);
      end

      assert (u_gold.g_round[block].u_round.valid_s3
          == (u_gold.valid_q[0] && !u_gold.ctrl_q[0].int_mode));
      assert (u_gold.g_round[block].u_round.valid_s4
          == (u_gold.valid_q[1] && !u_gold.ctrl_q[1].int_mode));
      assert (u_gold.g_round[block].u_round.valid_s5
          == (u_gold.valid_q[2] && !u_gold.ctrl_q[2].int_mode));
      assert (u_gold.g_round[block].u_round.valid_s6
          == (u_gold.valid_q[3] && !u_gold.ctrl_q[3].int_mode));

      if (u_gold.g_round[block].u_round.valid_s3) begin
        assert (u_gate.g_round[block].u_round.valid_s3);
        assert (u_gold.g_round[block].u_round.sign_s3 == u_gate.g_round[block].u_round.sign_s3);
        assert (u_gold.g_round[block].u_round.magnitude_s3
            == u_gate.g_round[block].u_round.magnitude_s3);
        assert (u_gold.g_round[block].u_round.exponent_s3
            == u_gate.g_round[block].u_round.exponent_s3);
        assert (u_gold.g_round[block].u_round.special_s3
            == u_gate.g_round[block].u_round.special_s3);
      end
      if (u_gold.g_round[block].u_round.valid_s4) begin
        assert (u_gate.g_round[block].u_round.valid_s4);
        assert (u_gold.g_round[block].u_round.sign_s4 == u_gate.g_round[block].u_round.sign_s4);
        assert (u_gold.g_round[block].u_round.zero_s4 == u_gate.g_round[block].u_round.zero_s4);
        assert (u_gold.g_round[block].u_round.magnitude_s4
            == u_gate.g_round[block].u_round.magnitude_s4);
        assert (u_gold.g_round[block].u_round.lead_zeros_s4
            == u_gate.g_round[block].u_round.lead_zeros_s4);
        assert (u_gold.g_round[block].u_round.exponent_s4
            == u_gate.g_round[block].u_round.exponent_s4);
        assert (u_gold.g_round[block].u_round.special_s4
            == u_gate.g_round[block].u_round.special_s4);
      end
      if (u_gold.g_round[block].u_round.valid_s5) begin
        assert (u_gate.g_round[block].u_round.valid_s5);
        assert (u_gold.g_round[block].u_round.sign_s5 == u_gate.g_round[block].u_round.sign_s5);
        assert (u_gold.g_round[block].u_round.zero_s5 == u_gate.g_round[block].u_round.zero_s5);
        assert (u_gold.g_round[block].u_round.norm_s5 == u_gate.g_round[block].u_round.norm_s5);
        assert (u_gold.g_round[block].u_round.denorm_shift_s5
            == u_gate.g_round[block].u_round.denorm_shift_s5);
        assert (u_gold.g_round[block].u_round.overflow_s5
            == u_gate.g_round[block].u_round.overflow_s5);
        assert (u_gold.g_round[block].u_round.exp_field_s5
            == u_gate.g_round[block].u_round.exp_field_s5);
        assert (u_gold.g_round[block].u_round.special_s5
            == u_gate.g_round[block].u_round.special_s5);
      end
      if (u_gold.g_round[block].u_round.valid_s6) begin
        assert (u_gate.g_round[block].u_round.valid_s6);
        assert (u_gold.g_round[block].u_round.sign_s6 == u_gate.g_round[block].u_round.sign_s6);
        assert (u_gold.g_round[block].u_round.zero_s6 == u_gate.g_round[block].u_round.zero_s6);
        assert (u_gold.g_round[block].u_round.overflow_s6
            == u_gate.g_round[block].u_round.overflow_s6);
        assert (u_gold.g_round[block].u_round.exp_s6 == u_gate.g_round[block].u_round.exp_s6);
        assert (u_gold.g_round[block].u_round.mantissa_s6
            == u_gate.g_round[block].u_round.mantissa_s6);
        assert (u_gold.g_round[block].u_round.guard_s6 == u_gate.g_round[block].u_round.guard_s6);
        assert (u_gold.g_round[block].u_round.sticky_s6 == u_gate.g_round[block].u_round.sticky_s6);
        assert (u_gold.g_round[block].u_round.special_s6
            == u_gate.g_round[block].u_round.special_s6);
      end
      if (u_gold.valid_q[STAGES-1] && !u_gold.ctrl_q[STAGES-1].int_mode) begin
        assert (u_gold.g_round[block].u_round.result_s7 == u_gate.g_round[block].u_round.result_s7);
      end
    end
  end

endmodule
