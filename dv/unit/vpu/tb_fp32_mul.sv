module tb_fp32_mul;

  localparam int unsigned VECTORS = 2000000;
  localparam int unsigned SEED = 32'h5EED_0B22;

  import "DPI-C" function int unsigned jm_ref_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );

  logic clk;
  // reset starts high, so that its assertion at time 0 is an edge for the asynchronous flops
  logic rst_n = 1'b1;
  logic in_valid;
  logic [31:0] in_a;
  logic [31:0] in_b;
  logic out_valid;
  logic [31:0] out_product;

  logic [31:0] expect_q[$];
  int unsigned errors;
  int unsigned checked;
  int unsigned cycle;
  int unsigned issue_cycle_q[$];

  jm_fp32_mul u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_a       (in_a),
      .in_b       (in_b),
      .out_valid  (out_valid),
      .out_product(out_product)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // operands near the format limits and near each other's reciprocal range
  function automatic logic [31:0] random_operand(logic [31:0] other);
    logic [31:0] value;
    int unsigned pick;
    pick  = $urandom_range(0, 15);
    value = $urandom();
    case (pick)
      0: value = 32'h7F80_0000 | ($urandom() & 32'h807F_FFFF);
      1: value = {value[31], 8'hFF, 23'b0};
      2: value = {value[31], 31'b0};
      3: value = {value[31], 8'h00, value[22:0]};
      4: value = {value[31], 8'h00, 23'($urandom_range(0, 7))};
      5: value = {value[31], 8'hFE, value[22:0]};
      6, 7:
      value = {value[31], 8'd254 - other[30:23] + 8'($urandom_range(0, 6)) - 8'd3, value[22:0]};
      8, 9:
      value = {value[31], 8'd127 - other[30:23] + 8'($urandom_range(0, 50)) - 8'd25, value[22:0]};
      10: value = {value[31], 8'd127 + 8'($urandom_range(0, 4)) - 8'd2, value[22:0]};
      11: value = {value[31], 8'h7F, 23'($urandom_range(0, 3)) << 21};
      default: ;
    endcase
    return value;
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (out_valid) begin
      if (expect_q.size() == 0) begin
        $display("ERROR unexpected result %08h", out_product);
        errors++;
      end else begin
        logic [31:0] expected;
        int unsigned issued;
        expected = expect_q.pop_front();
        issued   = issue_cycle_q.pop_front();
        if (cycle - issued != jm_pkg::FP32_MUL_LAT) begin
          if (errors < 20) $display("ERROR latency %0d", cycle - issued);
          errors++;
        end
        if (out_product !== expected) begin
          if (errors < 20) $display("ERROR got %08h expected %08h", out_product, expected);
          errors++;
        end
        checked++;
      end
    end
  end

  initial begin
    $display("tb_fp32_mul seed %0d vectors %0d", SEED, VECTORS);
    void'($urandom(SEED));
    cycle = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_a = '0;
    in_b = '0;
    errors = 0;
    checked = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned i = 0; i < VECTORS; i++) begin
      logic [31:0] a;
      logic [31:0] b;
      @(posedge clk);
      a = $urandom();
      if ($urandom_range(0, 3) == 0) a = random_operand(32'h3F80_0000);
      b = random_operand(a);
      if ($urandom_range(0, 1) == 1) {a, b} = {b, a};
      in_valid <= ($urandom_range(0, 7) != 0);
      in_a <= a;
      in_b <= b;
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (errors == 0 && expect_q.size() == 0 && checked > VECTORS / 2) begin
      $display("tb_fp32_mul checked %0d PASSED", checked);
    end else begin
      $display("ERROR tb_fp32_mul checked %0d errors %0d left %0d", checked, errors,
               expect_q.size());
      $fatal(1);
    end
    $finish;
  end

  always_ff @(posedge clk) begin
    if (in_valid && rst_n) begin
      expect_q.push_back(jm_ref_fp32_mul(in_a, in_b));
      issue_cycle_q.push_back(cycle);
    end
  end

endmodule
