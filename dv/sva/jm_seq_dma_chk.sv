module jm_seq_dma_chk
  import jm_pkg::*;
  import jm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_eng_abort,

    input logic         seq_dma_desc_valid,
    input logic         seq_dma_desc_ready,
    input jm_dma_desc_t seq_dma_desc,
    input logic         dma_seq_done_valid,
    input logic         request_valid,

    input logic    [1:0] a_credit_q,
    input logic    [1:0] b_credit_q,
    input c_unit_t       c_credit_q,
    input logic    [1:0] a_take,
    input logic          b_take,
    input logic          c_credit_take,
    input c_unit_t       c_credit_units,
    input logic          a_mark_valid,
    input logic          a_mark_room,
    input logic          b_mark_valid,
    input logic          b_mark_room,
    input logic          store_push,
    input logic          store_room,
    input logic          group_consume,
    input logic          landed,
    input logic          group_next,
    input logic          group_want,
    input logic          group_credit_fire,
    input logic          walk_take_c_mem
);

  // a group held for an A or B staging buffer, and a tile held for a C buffer
  c_credit_stall_operand :
  cover property (@(posedge clk) disable iff (!rst_n) group_next && group_want && !group_credit_fire);
  c_credit_stall_c :
  cover property (@(posedge clk) disable iff (!rst_n) walk_take_c_mem && (c_credit_q < c_credit_units));

  // descriptor holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_dma_desc_valid && !seq_dma_desc_ready && !cmd_eng_abort) |=> (cmd_eng_abort
      || (seq_dma_desc_valid && $stable(
      seq_dma_desc
  ))))
  else $error("sequencer descriptor changed while waiting");

  // every completion belongs to a request in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      (dma_seq_done_valid && !cmd_eng_abort) |-> request_valid)
  else $error("DMA completion with no sequencer request in flight");

  // buffer credits stay within the two buffers of each kind
  assert property (@(posedge clk) disable iff (!rst_n) (a_credit_q <= 2'd2) && (b_credit_q <= 2'd2))
  else $error("A or B buffer credit above two");

  assert property (@(posedge clk) disable iff (!rst_n) c_credit_q <= c_unit_t'(C_UNITS))
  else $error("C ring credit above its units");

  assert property (@(posedge clk) disable iff (!rst_n)
      (a_take <= a_credit_q) && (!b_take || (b_credit_q != '0)))
  else $error("A or B buffer taken with no credit");

  assert property (@(posedge clk) disable iff (!rst_n)
      c_credit_take |-> (c_credit_units != '0) && (c_credit_units <= c_credit_q))
  else $error("C ring units taken with no credit");

  // marks and stores never find their queue full
  assert property (@(posedge clk) disable iff (!rst_n)
      (!a_mark_valid || a_mark_room) && (!b_mark_valid || b_mark_room))
  else $error("release mark lost");

  assert property (@(posedge clk) disable iff (!rst_n) store_push |-> store_room)
  else $error("C store lost");

  // a staged group is walked only after its requests have landed
  assert property (@(posedge clk) disable iff (!rst_n) group_consume |-> landed)
  else $error("group walked before its operands landed");

endmodule
