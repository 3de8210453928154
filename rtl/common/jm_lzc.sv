module jm_lzc #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value,
    output logic [COUNT_W-1:0] zeros
);

  // WIDTH when value is zero
  always_comb begin
    zeros = COUNT_W'(WIDTH);
    for (int i = 0; i < WIDTH; i++) begin
      if (value[i]) begin
        zeros = COUNT_W'(WIDTH - 1 - i);
      end
    end
  end

endmodule
