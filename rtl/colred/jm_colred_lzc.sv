module jm_colred_lzc #(
    parameter int unsigned WIDTH = 128
) (
    input  logic [        WIDTH-1:0] bits,
    output logic [$clog2(WIDTH)-1:0] count,
    output logic                     zero
);

  // WIDTH must be a power of two
  if (WIDTH == 2) begin : g_leaf
    assign count = !bits[1];
    assign zero  = !(bits[1] || bits[0]);
  end else begin : g_node
    localparam int unsigned HALF = WIDTH / 2;

    logic [$clog2(HALF)-1:0] upper_count;
    logic [$clog2(HALF)-1:0] lower_count;
    logic upper_zero;
    logic lower_zero;

    jm_colred_lzc #(
        .WIDTH(HALF)
    ) u_upper (
        .bits (bits[WIDTH-1:HALF]),
        .count(upper_count),
        .zero (upper_zero)
    );

    jm_colred_lzc #(
        .WIDTH(HALF)
    ) u_lower (
        .bits (bits[HALF-1:0]),
        .count(lower_count),
        .zero (lower_zero)
    );

    assign count = upper_zero ? {1'b1, lower_count} : {1'b0, upper_count};
    assign zero  = upper_zero && lower_zero;
  end

endmodule
