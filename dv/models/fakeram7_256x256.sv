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

  logic [BITS-1:0] mem[WORDS];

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
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // read data holds until the next read
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
