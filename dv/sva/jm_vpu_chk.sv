module jm_vpu_chk
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_eng_abort,
    input logic seq_vpu_drain_valid,
    input logic seq_vpu_drain_ready,
    input jm_drain_t seq_vpu_drain,
    input logic vpu_seq_done_valid,
    input logic vpu_seq_idle,
    input logic acc_vpu_row_valid,
    input logic acc_vpu_row_ready,
    input jm_cfg#(BUILD)::drain_row_t acc_vpu_row,
    input logic vpu_spad_rd_valid,
    input logic vpu_spad_wr_valid,
    input logic spad_vpu_wr_ready,
    input jm_cfg#(BUILD)::spad_req_t vpu_spad_wr,
    input logic active_q,
    input logic [9:0] rows_done_q,
    input logic [9:0] head_rows
);

  // handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      seq_vpu_drain_valid && !seq_vpu_drain_ready |=> seq_vpu_drain_valid
          && $stable(
      seq_vpu_drain
  ));

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      vpu_spad_wr_valid && !spad_vpu_wr_ready |=> vpu_spad_wr_valid && $stable(
      vpu_spad_wr
  ));

  // writes carry at least one byte
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_spad_wr_valid |-> vpu_spad_wr.write && vpu_spad_wr.mask != '0);

  // rows arrive in the order of the drain
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      acc_vpu_row_valid && acc_vpu_row_ready |-> active_q
          && 10'(acc_vpu_row.row) == rows_done_q
          && acc_vpu_row.last == (rows_done_q == head_rows - 10'd1))
  else $error("drain row %0d arrived as row %0d", acc_vpu_row.row, rows_done_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_seq_idle |-> !vpu_spad_wr_valid && !vpu_seq_done_valid);

  assert property (@(posedge clk) disable iff (!rst_n) !vpu_spad_rd_valid);

endmodule
