module jm_spad_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic xbar_bank_valid_s1,
    input logic xbar_bank_write_s1,
    input logic xbar_bank_partial_s1,
    input logic request_valid_s2,
    input logic request_partial_s2,
    input logic merge_s3
);

  // request kinds
  assert property (@(posedge clk) disable iff (!rst_n) xbar_bank_write_s1 |-> xbar_bank_valid_s1);
  assert property (@(posedge clk) disable iff (!rst_n) xbar_bank_partial_s1 |-> xbar_bank_write_s1);

  // the held payload of a partial write must not be reloaded before its merge
  assert property (@(posedge clk) disable iff (!rst_n)
      (request_valid_s2 && request_partial_s2) |-> !xbar_bank_valid_s1)
  else $error("spad bank request arrived during a read-merge-write");

  assert property (@(posedge clk) disable iff (!rst_n) merge_s3 |-> !request_valid_s2);

endmodule
