module jm_pe_decode
  import jm_pkg::*;
  import jm_array_pkg::*;
(
    input  jm_in_fmt_e           fmt,
    input  logic           [7:0] data,
    output jm_pe_operand_t       operand
);

  logic [3:0] e4m3_exp;
  logic [2:0] e4m3_man;
  logic [4:0] e5m2_exp;
  logic [1:0] e5m2_man;
  logic [1:0] e2m1_exp;
  logic       e2m1_man;

  assign e4m3_exp = data[6:3];
  assign e4m3_man = data[2:0];
  assign e5m2_exp = data[6:2];
  assign e5m2_man = data[1:0];
  assign e2m1_exp = data[2:1];
  assign e2m1_man = data[0];

  // the shift is max(e, 1) - 1, so a subnormal and the smallest normal share it
  always_comb begin
    operand = '0;
    unique case (fmt)
      FMT_INT8: begin
        operand.sign = data[7];
        operand.sig  = data[7] ? 8'(-data) : data;
      end
      FMT_UINT8: begin
        operand.sig = data;
      end
      FMT_E4M3: begin
        operand.sign  = data[7];
        operand.sig   = (e4m3_exp != '0) ? {5'b00001, e4m3_man} : {5'b0, e4m3_man};
        operand.shift = (e4m3_exp != '0) ? {1'b0, e4m3_exp - 4'd1} : '0;
        operand.nan   = (e4m3_exp == '1) && (e4m3_man == '1);
      end
      FMT_E5M2: begin
        operand.sign = data[7];
        operand.sig = (e5m2_exp != '0) ? {6'b000001, e5m2_man} : {6'b0, e5m2_man};
        operand.shift = (e5m2_exp != '0) ? e5m2_exp - 5'd1 : '0;
        operand.nan = (e5m2_exp == '1) && (e5m2_man != '0);
        operand.infinite = (e5m2_exp == '1) && (e5m2_man == '0);
      end
      // an E2M1 operand outside an E2M1 pair takes its low nibble
      FMT_E2M1: begin
        operand.sign  = data[3];
        operand.sig   = (e2m1_exp != '0) ? {7'b1, e2m1_man} : {7'b0, e2m1_man};
        operand.shift = (e2m1_exp != '0) ? {3'b0, e2m1_exp - 2'd1} : '0;
      end
      default: operand = '0;
    endcase
  end

endmodule
