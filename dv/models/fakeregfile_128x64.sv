module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned WORDS = 128;

  logic [63:0] mem[WORDS];

  // random contents at time zero, left out of synthesis reads
`ifndef SYNTHESIS
  initial begin
    for (int i = 0; i < WORDS; i++) begin
      mem[i] = {$urandom(), $urandom()};
    end
    rdata_out = {$urandom(), $urandom()};
  end
`endif

  // both blocks sample mem before either update lands, so a read of the
  // word written at the same edge returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
