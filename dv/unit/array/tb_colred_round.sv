module tb_colred_round
  import jm_pkg::*;
  import tb_lane_pkg::*;
#(
    parameter int unsigned WIDTH = FP4_LANE_W
);

  localparam int unsigned EXP_W = 10;
  localparam int unsigned LATENCY = 5;

  logic clk = 1'b0;
  // reset falls at time 0, so that the asynchronous flops see an edge before the first clock
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  always #5 clk = ~clk;

  logic valid_s2;
  logic [WIDTH-1:0] value_s2;
  logic signed [EXP_W-1:0] exponent_s2;
  logic nan_s2;
  logic pinf_s2;
  logic ninf_s2;
  logic [31:0] result_s7;

  jm_colred_round #(
      .WIDTH(WIDTH),
      .EXP_W(EXP_W)
  ) u_round (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid_s2   (valid_s2),
      .value_s2   (value_s2),
      .exponent_s2(exponent_s2),
      .nan_s2     (nan_s2),
      .pinf_s2    (pinf_s2),
      .ninf_s2    (ninf_s2),
      .result_s7  (result_s7)
  );

  typedef struct {
    bit valid;
    logic [31:0] result;
    logic [WIDTH-1:0] value;
    int exponent;
  } expect_t;

  expect_t pending[LATENCY];
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned subnormal = 0;
  int unsigned overflow = 0;

  // exponents from far below the subnormal range to past overflow, half of them near the edges
  function automatic int random_exponent();
    case ($urandom_range(3))
      0: return $urandom_range(300) - 300;
      1: return -149 - int'(WIDTH) + int'($urandom_range(30));
      2: return 127 - int'(WIDTH) + int'($urandom_range(4));
      default: return int'($urandom_range(500)) - 250;
    endcase
  endfunction

  function automatic logic [WIDTH-1:0] random_value();
    case ($urandom_range(7))
      0: return '0;
      1: return {1'b1, {(WIDTH - 1) {1'b0}}};
      2: return WIDTH'($urandom_range(7));
      3: return -WIDTH'($urandom_range(7));
      default: return WIDTH'($urandom);
    endcase
  endfunction

  initial begin
    int unsigned seed;
    int unsigned count;
    expect_t entry;

    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    if (!$value$plusargs("values=%d", count)) count = 20000;
    $display("tb_colred_round width %0d seed %0d values %0d", WIDTH, seed, count);

    valid_s2 = 1'b0;
    value_s2 = '0;
    exponent_s2 = '0;
    nan_s2 = 1'b0;
    pinf_s2 = 1'b0;
    ninf_s2 = 1'b0;
    for (int stage = 0; stage < LATENCY; stage++) pending[stage] = '{valid: 0, result: '0, value: '0, exponent: 0};

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < count + LATENCY; cycle++) begin
      @(posedge clk);
      #1;

      if (pending[LATENCY-1].valid) begin
        checked++;
        if (result_s7 !== pending[LATENCY-1].result) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR value %h exponent %0d result %h expected %h", pending[LATENCY-1].value,
                     pending[LATENCY-1].exponent, result_s7, pending[LATENCY-1].result);
          end
        end
      end
      for (int stage = LATENCY - 1; stage > 0; stage--) pending[stage] = pending[stage-1];

      // next input, with random gaps
      entry = '{valid: 0, result: '0, value: '0, exponent: 0};
      valid_s2 = 1'b0;
      nan_s2 = 1'b0;
      pinf_s2 = 1'b0;
      ninf_s2 = 1'b0;
      if (cycle < count && $urandom_range(3) != 0) begin
        valid_s2 = 1'b1;
        value_s2 = random_value();
        exponent_s2 = EXP_W'(random_exponent());
        if ($urandom_range(49) == 0) nan_s2 = 1'b1;
        if ($urandom_range(49) == 0) pinf_s2 = 1'b1;
        if ($urandom_range(49) == 0) ninf_s2 = 1'b1;
        entry.valid = 1'b1;
        entry.value = value_s2;
        entry.exponent = int'(exponent_s2);
        if (nan_s2 || (pinf_s2 && ninf_s2)) begin
          entry.result = 32'h7FC0_0000;
        end else if (pinf_s2) begin
          entry.result = 32'h7F80_0000;
        end else if (ninf_s2) begin
          entry.result = 32'hFF80_0000;
        end else begin
          entry.result = round_fp32(128'($signed(value_s2)), int'(exponent_s2));
          if (entry.result[30:23] == 8'h00 && entry.result[22:0] != '0) subnormal++;
          if (entry.result[30:0] == 31'h7F80_0000) overflow++;
        end
      end
      pending[0] = entry;
    end

    $display("  subnormal %0d, overflow %0d", subnormal, overflow);
    if (errors == 0) begin
      $display("PASS tb_colred_round %0d values checked", checked);
    end else begin
      $display("FAIL tb_colred_round %0d errors in %0d values", errors, checked);
    end
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule
