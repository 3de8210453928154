// synthesis keeps this module as the macro cell, the body is for simulation only
(* blackbox *)
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned BITS = 256;
  localparam int unsigned CHUNK_BITS = 32;
  localparam int unsigned NOISE_W = 64;

  logic [BITS-1:0] mem[WORDS];
  logic [NOISE_W-1:0] noise_q;

  function automatic logic [NOISE_W-1:0] noise_step(input logic [NOISE_W-1:0] state);
    logic [NOISE_W-1:0] next;

    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  // random contents and output at time zero
  initial begin
    for (int word = 0; word < WORDS; word++) begin
      for (int chunk = 0; chunk < BITS / CHUNK_BITS; chunk++) begin
        mem[word][chunk*CHUNK_BITS+:CHUNK_BITS] = $urandom;
      end
    end
    for (int chunk = 0; chunk < BITS / CHUNK_BITS; chunk++) begin
      rd_out[chunk*CHUNK_BITS+:CHUNK_BITS] = $urandom;
    end
    noise_q = mem[0][NOISE_W-1:0] | NOISE_W'(1);
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read data is valid only in the cycle after a read. Every later cycle drives noise (X
  // outside Verilator), so a user that expects the output to hold sees wrong data. The noise
  // comes from a local generator to leave the testbench's random stream alone.
  always @(posedge clk) begin
    noise_q <= noise_step(noise_q);
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
`ifdef VERILATOR
      for (int slot = 0; slot < BITS / NOISE_W; slot++) begin
        rd_out[slot*NOISE_W+:NOISE_W] <= noise_q ^ {NOISE_W / 8{8'(slot * 37 + 11)}};
      end
`else
      rd_out <= 'x;
`endif
    end
  end

endmodule
