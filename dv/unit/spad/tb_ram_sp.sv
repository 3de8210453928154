module tb_ram_sp #(
    parameter int unsigned WIDTH = 70,
    parameter int unsigned DEPTH = 600
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned RUN_CYCLES = 50000;
  localparam int unsigned MAX_REPORTS = 20;

  logic enable;
  logic write;
  logic [ADDR_W-1:0] address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  jm_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_data)
  );

  // reference
  logic [WIDTH-1:0] ref_word[DEPTH];
  logic ref_known[DEPTH];
  logic [WIDTH-1:0] expected_data;
  logic expected_known;
  int unsigned cycle;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned words_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(7));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      ref_known[word] = 1'b0;
    end
    expected_known = 1'b0;
    errors = 0;
    reads_checked = 0;
    words_checked = 0;
  end

  // read data is compared in the cycle after the read only
  /* verilator lint_off BLKSEQ */
  // the reference is updated in place before the next edge is driven
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle  <= 0;
      enable <= 1'b0;
      write  <= 1'b0;
    end else begin
      if (expected_known) begin
        words_checked++;
        if (read_data != expected_data) begin
          errors++;
          if (errors <= MAX_REPORTS) begin
            $display("ERROR cycle %0d: read %h expected %h", cycle, read_data, expected_data);
          end
        end
      end

      expected_known = 1'b0;
      if (enable && !write) begin
        expected_known = ref_known[address];
        expected_data  = ref_word[address];
        reads_checked++;
      end else if (enable && write) begin
        ref_word[address]  = write_data;
        ref_known[address] = 1'b1;
      end

      enable <= $urandom_range(99) < 70;
      write <= $urandom_range(1) == 1;
      address <= random_address();
      write_data <= random_word();

      if (cycle == RUN_CYCLES) begin
        $display("%0d x %0d: %0d reads, %0d words of read data compared", WIDTH, DEPTH,
                 reads_checked, words_checked);
        if (errors != 0) begin
          $fatal(1, "jm_ram_sp test failed with %0d errors", errors);
        end
        $display("PASS");
        $finish;
      end
      cycle <= cycle + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
