module jm_pe_decode_fp4
  import jm_array_pkg::*;
(
    input  logic       [3:0] nibble,
    output jm_pe_fp4_t       operand
);

  logic [1:0] exponent;

  assign exponent = nibble[2:1];

  assign operand.sign = nibble[3];
  assign operand.sig = (exponent != '0) ? {1'b1, nibble[0]} : {1'b0, nibble[0]};
  assign operand.shift = (exponent != '0) ? exponent - 2'd1 : '0;

endmodule
