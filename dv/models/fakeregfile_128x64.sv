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
  logic [63:0] noise_q;

  function automatic logic [63:0] noise_step(input logic [63:0] state);
    logic [63:0] next;

    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  // random contents at time zero, left out of synthesis reads
`ifndef SYNTHESIS
  initial begin
    for (int i = 0; i < WORDS; i++) begin
      mem[i] = {$urandom(), $urandom()};
    end
    rdata_out = {$urandom(), $urandom()};
    noise_q   = mem[0] | 64'd1;
  end
`endif

  // Read data is valid only in the cycle after a read. Every later cycle drives noise (X
  // outside Verilator), so a user that expects the output to hold sees wrong data. The noise
  // comes from a local generator to leave the testbench's random stream alone.
  always @(posedge rclk) begin
    noise_q <= noise_step(noise_q);
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
`ifdef VERILATOR
      rdata_out <= noise_q;
`else
      rdata_out <= 'x;
`endif
    end
  end

  // both blocks sample mem before either update lands, so a read of the
  // word written at the same edge returns the old word
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
