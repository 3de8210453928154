module jm_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,

    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic [ WIDTH-1:0] wr_mask
);

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_AW = 7;
  localparam int unsigned MACROS_WIDE = WIDTH / MACRO_W;
  localparam int unsigned MACROS_DEEP = DEPTH / MACRO_WORDS;
  localparam int unsigned BANK_W = (MACROS_DEEP > 1) ? $clog2(MACROS_DEEP) : 1;

  if (WIDTH % MACRO_W != 0 || DEPTH % MACRO_WORDS != 0 || MACROS_DEEP == 0) begin : g_bad_shape
    $error("jm_ram_1r1w needs WIDTH a multiple of 64 and DEPTH a multiple of 128");
  end

  logic [MACROS_DEEP-1:0][WIDTH-1:0] bank_rd_data;
  logic [BANK_W-1:0] rd_bank;
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_W-1:0] rd_bank_q;

  if (MACROS_DEEP > 1) begin : g_banked
    assign rd_bank = rd_addr[ADDR_W-1:MACRO_AW];
    assign wr_bank = wr_addr[ADDR_W-1:MACRO_AW];
  end else begin : g_single
    assign rd_bank = '0;
    assign wr_bank = '0;
  end

  // bank of the read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
    end else if (rd_en) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data = bank_rd_data[rd_bank_q];

  for (genvar bank = 0; bank < MACROS_DEEP; bank++) begin : g_bank
    for (genvar slot = 0; slot < MACROS_WIDE; slot++) begin : g_slot
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en && (rd_bank == BANK_W'(bank))),
          .raddr_in (rd_addr[MACRO_AW-1:0]),
          .rdata_out(bank_rd_data[bank][slot*MACRO_W+:MACRO_W]),
          .wclk     (clk),
          .wen_in   (wr_en && (wr_bank == BANK_W'(bank))),
          .waddr_in (wr_addr[MACRO_AW-1:0]),
          .wdata_in (wr_data[slot*MACRO_W+:MACRO_W]),
          .wmask_in (wr_mask[slot*MACRO_W+:MACRO_W])
      );
    end
  end

endmodule
