module jm_acc_chk
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_eng_abort,
    input jm_cfg#(BUILD)::acc_upd_t [jm_cfg#(BUILD)::COLS-1:0] colred_acc_upd,
    input logic seq_acc_take_valid,
    input logic seq_acc_take_half,
    input logic [ACC_HALVES-1:0] acc_seq_owned,
    input logic seq_acc_drain_valid,
    input logic seq_acc_drain_ready,
    input jm_drain_t seq_acc_drain,
    input logic acc_seq_idle,
    input logic acc_vpu_row_valid,
    input logic acc_vpu_row_ready,
    input jm_cfg#(BUILD)::drain_row_t acc_vpu_row,
    input logic [jm_array_dim(BUILD)/2-1:0] slice_wr_valid,
    input logic [jm_array_dim(BUILD)/2-1:0] slice_wr_half,
    input logic marker_set,
    input logic marker_half,
    input logic rd_issue,
    input logic release_valid,
    input logic release_half,
    input logic half_q,
    input logic [9:0] row_q,
    input logic abort_clear
);

  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned PAIRS = COLS / 2;

  logic [ACC_HALVES-1:0] closed_q;

  // tile closed at the last column until the half is taken again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '0;
    end else if (abort_clear) begin
      closed_q <= '0;
    end else begin
      for (int half = 0; half < ACC_HALVES; half++) begin
        if (seq_acc_take_valid && seq_acc_take_half == 1'(half)) begin
          closed_q[half] <= 1'b0;
        end else if (marker_set && marker_half == 1'(half)) begin
          closed_q[half] <= 1'b1;
        end
      end
    end
  end

  // no take of an owned half
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_acc_take_valid |-> !acc_seq_owned[seq_acc_take_half])
  else $error("take of owned half %0d", seq_acc_take_half);

  // a take owns the half from the next cycle
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      seq_acc_take_valid |=> acc_seq_owned[$past(
      seq_acc_take_half
  )]);

  // updates only to owned halves
  for (genvar col = 0; col < COLS; col++) begin : g_col
    assert property (@(posedge clk) disable iff (!rst_n)
        colred_acc_upd[col].valid |-> acc_seq_owned[colred_acc_upd[col].tag.half])
    else
      $error("column %0d update to half %0d that is not owned", col, colred_acc_upd[col].tag.half);
  end

  // no write to a half after its last marker
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_wr_valid[pair] |-> !closed_q[slice_wr_half[pair]])
    else $error("pair %0d writes half %0d after its last marker", pair, slice_wr_half[pair]);
  end

  // drain reads only a closed half
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue |-> closed_q[half_q] && acc_seq_owned[half_q])
  else $error("drain read of half %0d row %0d before its last marker", half_q, row_q);

  // ownership ends with the last drain row or an abort
  for (genvar half = 0; half < ACC_HALVES; half++) begin : g_release
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        acc_seq_owned[half]
    ) |-> $past(
        abort_clear
    ) || $past(
        release_valid && release_half == 1'(half)
    ));
  end

  // abort leaves nothing owned
  assert property (@(posedge clk) disable iff (!rst_n) abort_clear |=> acc_seq_owned == '0);

  assert property (@(posedge clk) disable iff (!rst_n) acc_seq_idle |-> !acc_vpu_row_valid);

  // handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      seq_acc_drain_valid && !seq_acc_drain_ready |=> seq_acc_drain_valid
          && $stable(
      seq_acc_drain
  ));

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      acc_vpu_row_valid && !acc_vpu_row_ready |=> acc_vpu_row_valid && $stable(
      acc_vpu_row
  ));

endmodule
