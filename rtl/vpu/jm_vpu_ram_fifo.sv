module jm_vpu_ram_fifo #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic [$clog2(DEPTH+4)-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SKID = 2;

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic reading_q;
  logic push;
  logic read;
  logic pop;
  logic [WIDTH-1:0] rd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // a read is started only with room in the skid
  logic skid_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(SKID+1)-1:0] skid_count;

  assign in_ready = (stored_q != COUNT_W'(DEPTH));
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // one read in flight, the skid holds what the reader is not taking
  assign read = (stored_q != '0) && (32'(skid_count) + 32'(reading_q) - 32'(pop) < SKID);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      stored_q  <= '0;
      reading_q <= 1'b0;
    end else if (flush) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      stored_q  <= '0;
      reading_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push != read) begin
        stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      reading_q <= read;
    end
  end

  jm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read),
      .rd_addr(rd_ptr_q),
      .rd_data(rd_data),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data),
      .wr_mask('1)
  );

  jm_fifo #(
      .T    (logic [WIDTH-1:0]),
      .DEPTH(SKID)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (reading_q && !flush),
      .in_ready (skid_in_ready),
      .in_data  (rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (skid_count)
  );

  assign count = ($clog2(
      DEPTH + 4
  ))'(stored_q) + ($clog2(
      DEPTH + 4
  ))'(skid_count) + ($clog2(
      DEPTH + 4
  ))'(reading_q);

endmodule
