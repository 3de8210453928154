module jm_sfu_operands_chk
  import jm_sfu_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     out_valid,
    input sfu_tag_t out_tag,
    input sfu_vec_t out_vec
);

  localparam logic signed [SFU_W-1:0] TWO = SFU_ONE <<< 1;

  // the linear stages see both operands in [1, 2), except for zero arguments, whose result is
  // replaced, and a numerator of 0 or less for tiny tanh
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_vec.mode == MODE_DIVIDE && out_tag.arg[30:0] != '0 |-> out_vec.x >= SFU_ONE && out_vec.x < TWO
          && (out_vec.y <= 0 || (out_vec.y >= SFU_ONE && out_vec.y < TWO)) && out_vec.z == '0)
  else $error("division operands outside [1, 2): x %h y %h", out_vec.x, out_vec.y);

endmodule
