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
    input logic cmd_vpu_pp_valid,
    input logic cmd_vpu_pp_ready,
    input jm_pp_desc_t cmd_vpu_pp,
    input logic vpu_cmd_done_valid,
    input logic acc_vpu_row_valid,
    input logic acc_vpu_row_ready,
    input jm_cfg#(BUILD)::drain_row_t acc_vpu_row,
    input logic vpu_spad_rd_valid,
    input logic vpu_spad_wr_valid,
    input logic spad_vpu_wr_ready,
    input jm_cfg#(BUILD)::spad_req_t vpu_spad_wr,
    input logic job_active,
    input logic job_pp,
    input logic [16:0] job_row,
    input logic [16:0] job_rows,
    input logic pp_busy,
    input logic src_beat_valid,
    input logic src_beat_ready,
    input logic src_row_last,
    input logic row_last_beat
);

  // handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      seq_vpu_drain_valid && !seq_vpu_drain_ready |=> seq_vpu_drain_valid
          && $stable(
      seq_vpu_drain
  ));

  // The post-process descriptor is checked in jm_cmd_chk, because a known failure withdraws a
  // younger descriptor and only the command processor's checker sees the stop point.

  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_spad_wr_valid && !spad_vpu_wr_ready |=> vpu_spad_wr_valid && $stable(
      vpu_spad_wr
  ));

  // writes carry at least one byte
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_spad_wr_valid |-> vpu_spad_wr.write && vpu_spad_wr.mask != '0);

  // rows arrive in the order of the drain
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      acc_vpu_row_valid && acc_vpu_row_ready |-> job_active && !job_pp
          && 17'(acc_vpu_row.row) == job_row && acc_vpu_row.last == (job_row + 17'd1 == job_rows))
  else $error("drain row %0d arrived as row %0d", acc_vpu_row.row, job_row);

  // the source reader and the row counters agree on row ends
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      src_beat_valid && src_beat_ready |-> row_last_beat == src_row_last);

  // one post-process at a time, one completion each
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      vpu_cmd_done_valid |-> pp_busy);

  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_abort)
      cmd_vpu_pp_valid && cmd_vpu_pp_ready |-> !pp_busy);

  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_seq_idle |-> !vpu_spad_wr_valid && !vpu_spad_rd_valid && !vpu_seq_done_valid
          && !vpu_cmd_done_valid);

endmodule
