module tb_fp32_add;

  localparam int unsigned LATENCY = 5;
  localparam int unsigned VECTORS = 2000000;
  localparam int unsigned SEED = 32'h5EED_0A11;

  import "DPI-C" function int unsigned jm_ref_fp32_add(
    input int unsigned a,
    input int unsigned b
  );

  logic clk;
  // reset starts high, so that its assertion at time 0 is an edge for the asynchronous flops
  logic rst_n = 1'b1;
  logic in_valid;
  logic in_int;
  logic [31:0] in_a;
  logic [31:0] in_b;
  logic out_valid;
  logic [31:0] out_sum;

  logic [31:0] expect_q[$];
  int unsigned errors;
  int unsigned checked;

  jm_fp32_add u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_int   (in_int),
      .in_a     (in_a),
      .in_b     (in_b),
      .out_valid(out_valid),
      .out_sum  (out_sum)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic logic [31:0] random_operand(logic [31:0] other);
    logic [31:0] value;
    int unsigned pick;
    pick  = $urandom_range(0, 15);
    value = $urandom();
    case (pick)
      0: value = 32'h7FC0_0000 | ($urandom() & 32'h803F_FFFF);
      1: value = {value[31], 8'hFF, 23'b0};
      2: value = {value[31], 31'b0};
      3: value = {value[31], 8'h00, value[22:0]};
      4: value = {value[31], 8'h01, value[22:0]};
      5: value = {value[31], 8'hFE, value[22:0]};
      6, 7, 8: value = {value[31], other[30:23] + 8'($urandom_range(0, 4)) - 8'd2, value[22:0]};
      9: value = {~other[31], other[30:0]};
      10: value = {~other[31], other[30:2], value[1:0]};
      11: value = {value[31], other[30:23] - 8'($urandom_range(20, 30)), value[22:0]};
      default: ;
    endcase
    return value;
  endfunction

  initial begin
    $display("tb_fp32_add seed %0d vectors %0d", SEED, VECTORS);
    void'($urandom(SEED));
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_int = 1'b0;
    in_a = '0;
    in_b = '0;
    errors = 0;
    checked = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned i = 0; i < VECTORS; i++) begin
      logic [31:0] a;
      logic [31:0] b;
      logic int_mode;
      @(posedge clk);
      a = $urandom();
      b = random_operand(a);
      if ($urandom_range(0, 1) == 1) begin
        {a, b} = {b, a};
      end
      int_mode = ($urandom_range(0, 7) == 0);
      in_valid <= ($urandom_range(0, 9) != 0);
      in_int <= int_mode;
      in_a <= a;
      in_b <= b;
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (LATENCY + 2) @(posedge clk);
    if (expect_q.size() != 0) begin
      errors++;
      $display("ERROR %0d results missing", expect_q.size());
    end
    $display("tb_fp32_add checked %0d errors %0d", checked, errors);
    if (errors != 0) begin
      $fatal(1, "tb_fp32_add FAILED");
    end
    $display("tb_fp32_add PASSED");
    $finish;
  end

  // reference and compare
  logic [31:0] operand_q[$];
  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      expect_q.push_back(in_int ? in_a + in_b : jm_ref_fp32_add(in_a, in_b));
      operand_q.push_back(in_a);
      operand_q.push_back(in_b);
    end
    if (rst_n && out_valid) begin
      logic [31:0] expected;
      logic [31:0] a;
      logic [31:0] b;
      expected = expect_q.pop_front();
      a = operand_q.pop_front();
      b = operand_q.pop_front();
      checked++;
      if (out_sum !== expected) begin
        errors++;
        if (errors < 20) begin
          $display("ERROR %08x + %08x gave %08x expected %08x", a, b, out_sum, expected);
        end
      end
    end
  end

  // watchdog
  initial begin
    repeat (VECTORS * 2 + 1000) @(posedge clk);
    $fatal(1, "tb_fp32_add watchdog");
  end

endmodule
