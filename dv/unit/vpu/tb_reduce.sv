module tb_reduce #(
    parameter int unsigned LANES = 16,
    parameter int unsigned ROWS = 4000,
    parameter bit TRACE = 0
);

  localparam int unsigned SEED = 32'h5EED_0D44;
  // a chunk per beat needs a free cycle after every fourth beat of a row
  localparam bit CHUNK_GAP = (16 / LANES) * 4 < 5;

  import "DPI-C" function void jm_ref_row_push(input int unsigned value);
  import "DPI-C" function int unsigned jm_ref_row_reduce(input int unsigned is_max);

  logic clk;
  // reset starts high, so that its assertion at time 0 is an edge for the asynchronous flops
  logic rst_n = 1'b1;
  logic in_valid;
  logic in_max;
  logic in_row_last;
  logic [LANES-1:0] in_lane_valid;
  logic [LANES-1:0][31:0] in_values;
  logic out_valid;
  logic [31:0] out_value;

  logic [31:0] expect_q[$];
  logic [LANES-1:0][31:0] beat_values;
  logic [LANES-1:0] beat_valid;
  int unsigned errors = 0;
  int unsigned checked = 0;

  jm_vpu_reduce #(
      .LANES(LANES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (1'b0),
      .in_valid     (in_valid),
      .in_max       (in_max),
      .in_row_last  (in_row_last),
      .in_lane_valid(in_lane_valid),
      .in_values    (in_values),
      .out_valid    (out_valid),
      .out_value    (out_value)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic logic [31:0] random_value(int unsigned row_kind);
    logic [31:0] value;
    value = $urandom();
    case ($urandom_range(
        0, 19
    ))
      0: value = {value[31], 31'b0};
      1: value = {value[31], 8'hFF, 23'b0};
      2: if (row_kind == 0) value = 32'h7F80_0001 | (value & 32'h803F_FFFF);
      3: value = {value[31], 8'h00, value[22:0]};
      4: value = {value[31], 8'hFE, value[22:0]};
      default: value = {value[31], 8'd120 + 8'($urandom_range(0, 16)), value[22:0]};
    endcase
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (TRACE && in_valid)
      $display(
          "beat max %0d last %0d valid %b values %p", in_max, in_row_last, in_lane_valid, in_values
      );
    if (out_valid) begin
      logic [31:0] expected;
      expected = expect_q.pop_front();
      if (out_value !== expected) begin
        if (errors < 20) begin
          $display("ERROR row %0d got %08h expected %08h", checked, out_value, expected);
        end
        errors++;
      end
      checked++;
    end
  end

  initial begin
    $display("tb_reduce lanes %0d seed %0d rows %0d", LANES, SEED, ROWS);
    void'($urandom(SEED));
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_max = 1'b0;
    in_row_last = 1'b0;
    in_lane_valid = '0;
    in_values = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned row = 0; row < ROWS; row++) begin
      int unsigned cols;
      int unsigned beats;
      int unsigned row_kind;
      logic is_max;
      cols = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 20) : $urandom_range(1, 300);
      beats = (cols + LANES - 1) / LANES;
      row_kind = $urandom_range(0, 9);
      is_max = 1'($urandom_range(0, 1));
      for (int unsigned beat = 0; beat < beats; beat++) begin
        @(posedge clk);
        while ($urandom_range(
            0, 9
        ) == 0) begin
          in_valid <= 1'b0;
          @(posedge clk);
        end
        // the beat is built first and driven with one assignment each
        for (int lane = 0; lane < LANES; lane++) begin
          beat_values[lane] = random_value(row_kind);
          beat_valid[lane]  = (beat * LANES + lane < cols);
          if (beat_valid[lane]) jm_ref_row_push(beat_values[lane]);
        end
        in_valid <= 1'b1;
        in_max <= is_max;
        in_row_last <= (beat == beats - 1);
        in_values <= beat_values;
        in_lane_valid <= beat_valid;
        if (CHUNK_GAP && beat % 4 == 3 && beat != beats - 1) begin
          @(posedge clk);
          in_valid <= 1'b0;
        end
      end
      expect_q.push_back(jm_ref_row_reduce(is_max));
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (200) @(posedge clk);
    if (errors == 0 && checked == ROWS && expect_q.size() == 0) begin
      $display("tb_reduce checked %0d PASSED", checked);
    end else begin
      $display("ERROR tb_reduce checked %0d errors %0d left %0d", checked, errors, expect_q.size());
      $fatal(1);
    end
    $finish;
  end

endmodule
