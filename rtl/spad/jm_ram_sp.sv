module jm_ram_sp #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int unsigned PADDED_ADDR_W = MACRO_ADDR_W + ROW_W;

  logic [PADDED_ADDR_W-1:0] padded_address;
  logic [MACRO_ADDR_W-1:0] macro_address;
  logic [ROW_W-1:0] row_select;
  logic [PADDED_WIDTH-1:0] padded_write_data;
  logic [ROWS-1:0][PADDED_WIDTH-1:0] row_read_data;
  logic [ROW_W-1:0] read_row_q;

  // address split
  assign padded_address = PADDED_ADDR_W'(address);
  assign macro_address = padded_address[MACRO_ADDR_W-1:0];
  assign row_select = padded_address[MACRO_ADDR_W+:ROW_W];
  assign padded_write_data = PADDED_WIDTH'(write_data);

  // macro grid
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (enable && (row_select == ROW_W'(row))),
          .we_in  (write),
          .addr_in(macro_address),
          .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // row of the last read, data select only so it carries no reset
  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_row_q <= row_select;
    end
  end

  assign read_data = row_read_data[read_row_q][WIDTH-1:0];

endmodule
