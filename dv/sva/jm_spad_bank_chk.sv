module jm_spad_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic xbar_bank_valid_s1,
    input logic xbar_bank_write_s1,
    input logic xbar_bank_partial_s1,
    input logic request_valid_s2,
    input logic request_partial_s2,
    input logic merge_s3,
    input logic ram_enable,
    input logic ram_write
);

  // request kinds
  assert property (@(posedge clk) disable iff (!rst_n) xbar_bank_write_s1 |-> xbar_bank_valid_s1);
  assert property (@(posedge clk) disable iff (!rst_n) xbar_bank_partial_s1 |-> xbar_bank_write_s1);

  // the held payload of a partial write must not be reloaded before its merge
  assert property (@(posedge clk) disable iff (!rst_n)
      (request_valid_s2 && request_partial_s2) |-> !xbar_bank_valid_s1)
  else $error("spad bank request arrived during a read-merge-write");

  assert property (@(posedge clk) disable iff (!rst_n) merge_s3 |-> !request_valid_s2);

  // the macro output is valid only in the cycle after a read, which is where the merge takes it
  assert property (@(posedge clk) disable iff (!rst_n) merge_s3 |-> $past(ram_enable && !ram_write))
  else $error("spad bank merge without a read in the previous cycle");

endmodule
