module jm_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    parameter  bit          HOLD   = 1'b0,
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
  logic [WIDTH-1:0] macro_rd_data;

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

  assign macro_rd_data = bank_rd_data[rd_bank_q];

  // The macro output is valid only in the cycle after a read. With HOLD the word is
  // captured in that cycle and shown from the flop until the next read, which keeps the
  // read latency at one cycle.
  if (HOLD) begin : g_hold
    logic rd_valid_q;
    logic [WIDTH-1:0] rd_hold_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_q <= 1'b0;
      end else begin
        rd_valid_q <= rd_en;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_valid_q) begin
        rd_hold_q <= macro_rd_data;
      end
    end

    assign rd_data = rd_valid_q ? macro_rd_data : rd_hold_q;
  end else begin : g_direct
    assign rd_data = macro_rd_data;
  end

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
