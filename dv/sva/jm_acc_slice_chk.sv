module jm_acc_slice_chk
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE,
    parameter int unsigned CHAIN = 1,
    parameter int unsigned CHAIN_LAT = 5
) (
    input logic clk,
    input logic rst_n,
    input jm_cfg#(BUILD)::acc_upd_t colred_slice_even_upd,
    input jm_cfg#(BUILD)::acc_upd_t colred_slice_odd_upd,
    input logic drain_slice_rd_en,
    input logic drain_slice_rd_half,
    input logic [ACC_HALVES-1:0] ram_rd_en,
    input logic drain_half_q,
    input logic [63:0] slice_drain_rd_data,
    input logic s0_valid,
    input logic s0_half,
    input logic wr_valid,
    input logic [1:0][CHAIN-1:0] adder_out_valid,
    input logic [ACC_ROW_W-1:0] s0_row,
    input logic s0_first,
    input logic s1_valid,
    input logic s1_first,
    input logic match_wr_s1,
    input logic match_h1_s1,
    input logic match_late_s1
);

  // each forwarding source taken
  c_forward_write :
  cover property (@(posedge clk) disable iff (!rst_n) s1_valid && !s1_first && match_wr_s1);
  c_forward_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !s1_first && !match_wr_s1 && match_h1_s1);
  c_forward_late :
  cover property (@(posedge clk) disable iff (!rst_n) s1_valid && !s1_first && match_late_s1);

  // The slice needs CHAIN_LAT cycles or more between two updates of one row, so two updates
  // that close are the tightest back-to-back accumulation it accepts.
  c_same_row_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) s0_valid && !s0_first && $past(
      s0_valid, CHAIN_LAT
  ) && s0_row == $past(
      s0_row, CHAIN_LAT
  ) && s0_half == $past(
      s0_half, CHAIN_LAT
  ));

  // both columns of a pair carry the same array row one cycle apart
  assert property (@(posedge clk) disable iff (!rst_n) colred_slice_odd_upd.valid == $past(
      colred_slice_even_upd.valid
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      colred_slice_odd_upd.valid |-> colred_slice_odd_upd.tag == $past(
      colred_slice_even_upd.tag
  ) && colred_slice_odd_upd.kind == $past(
      colred_slice_even_upd.kind
  ));

  // the chain is deep enough for every block
  assert property (@(posedge clk) disable iff (!rst_n)
      colred_slice_odd_upd.valid && colred_slice_odd_upd.kind == ACC_FP32
          |-> colred_slice_odd_upd.blocks.count <= 3'(CHAIN));

  assert property (@(posedge clk) disable iff (!rst_n)
      colred_slice_even_upd.valid && colred_slice_even_upd.kind == ACC_FP32
          |-> colred_slice_even_upd.blocks.count <= 3'(CHAIN));

  // a drain never shares the read port of its half with an update
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_slice_rd_en && s0_valid |-> drain_slice_rd_half != s0_half)
  else $error("drain read and update read of half %0d in one cycle", s0_half);

  // A drain row is captured from the slice while it waits for the output register, so it
  // must not change before the next read of its half.
  logic drain_port_read;

  assign drain_port_read = ram_rd_en[drain_half_q];

  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      drain_port_read
  ) && $stable(
      drain_half_q
  ) |-> $stable(
      slice_drain_rd_data
  ))
  else $error("drain read data of half %0d changed without a read", drain_half_q);

  // every adder of the chain runs in step with the control
  for (genvar col = 0; col < 2; col++) begin : g_col
    assert property (@(posedge clk) disable iff (!rst_n) adder_out_valid[col][CHAIN-1] == wr_valid);
  end

endmodule
