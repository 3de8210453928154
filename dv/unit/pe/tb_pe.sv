module tb_pe
  import jm_pkg::*;
  import jm_array_pkg::*;
  import tb_lane_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
);

  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned PES = 4;
  localparam int unsigned CYCLES = 200000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;
  localparam int unsigned PAIRS = 10;

  // rows under test cover both FP4 lanes and both halves
  function automatic int unsigned pe_row(int unsigned index);
    int unsigned large_rows[PES] = '{0, 16, 40, 63};
    int unsigned small_rows[PES] = '{0, 7, 8, 15};
    return (BUILD == JM_BUILD_LARGE) ? large_rows[index] : small_rows[index];
  endfunction

  logic clk = 1'b0;
  // reset falls at time 0, so that the asynchronous flops see an edge before the first clock
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  always #5 clk = ~clk;

  jm_pe_act_t act;
  logic wt_valid;
  logic wt_bank;
  jm_in_fmt_e wt_fmt;
  logic [7:0] wt_data;
  jm_lane_t psum_in;
  jm_pe_act_t act_out[PES];
  jm_lane_t psum_out[PES];

  for (genvar index = 0; index < PES; index++) begin : g_pe
    jm_pe #(
        .FP4_LANE((pe_row(index) % (ROWS / 2)) / 16)
    ) u_pe (
        .clk              (clk),
        .rst_n            (rst_n),
        .left_pe_act      (act),
        .pe_right_act_q   (act_out[index]),
        .array_pe_wt_valid(wt_valid),
        .array_pe_wt_bank (wt_bank),
        .array_pe_wt_fmt  (wt_fmt),
        .array_pe_wt_data (wt_data),
        .prev_pe_psum     (psum_in),
        .pe_next_psum_s2  (psum_out[index])
    );
  end

  function automatic jm_lane_t model_psum(jm_lane_t psum, product_t product, int unsigned row);
    jm_lane_t result;
    int unsigned lane;
    result = psum;
    if (!product.valid) return result;
    if (product.fp4) begin
      lane = (row % (ROWS / 2)) / 16;
      result.value[lane*FP4_LANE_W+:FP4_LANE_W] =
          psum.value[lane*FP4_LANE_W+:FP4_LANE_W] + product.fp4_sum;
    end else begin
      result.value = psum.value + product.value;
      result.nan   = psum.nan | product.nan;
      result.pinf  = psum.pinf | product.pinf;
      result.ninf  = psum.ninf | product.ninf;
    end
    return result;
  endfunction

  // stimulus
  function automatic logic [7:0] random_code(jm_in_fmt_e fmt);
    int unsigned pick;
    logic sign;
    pick = $urandom_range(99);
    sign = 1'($urandom);
    case (fmt)
      FMT_E4M3: begin
        if (pick < 8) return {sign, 7'h00};
        if (pick < 20) return {sign, 4'h0, 3'($urandom)};
        if (pick < 26) return {sign, 7'h7F};
        if (pick < 30) return {sign, 7'h7E};
        if (pick < 34) return {sign, 4'h1, 3'($urandom)};
      end
      FMT_E5M2: begin
        if (pick < 8) return {sign, 7'h00};
        if (pick < 20) return {sign, 5'h00, 2'($urandom)};
        if (pick < 26) return {sign, 5'h1F, 2'($urandom)};
        if (pick < 30) return {sign, 7'h7C};
        if (pick < 34) return {sign, 7'h7B};
      end
      FMT_INT8, FMT_UINT8: begin
        if (pick < 8) return 8'h00;
        if (pick < 14) return 8'h80;
        if (pick < 20) return 8'hFF;
        if (pick < 24) return 8'h7F;
      end
      default: ;
    endcase
    return 8'($urandom);
  endfunction

  function automatic jm_in_fmt_e random_fmt();
    jm_in_fmt_e formats[5] = '{FMT_INT8, FMT_UINT8, FMT_E4M3, FMT_E5M2, FMT_E2M1};
    return formats[$urandom_range(4)];
  endfunction

  function automatic jm_in_fmt_e partner_fmt(jm_in_fmt_e b_fmt);
    case (b_fmt)
      FMT_INT8, FMT_UINT8: return $urandom_range(1) ? FMT_INT8 : FMT_UINT8;
      FMT_E4M3, FMT_E5M2: return $urandom_range(1) ? FMT_E4M3 : FMT_E5M2;
      default: return FMT_E2M1;
    endcase
  endfunction

  function automatic int unsigned pair_index(jm_in_fmt_e a_fmt, jm_in_fmt_e b_fmt);
    if (a_fmt == FMT_E2M1) return 9;
    if (is_int8(a_fmt)) return (a_fmt == FMT_UINT8 ? 2 : 0) + (b_fmt == FMT_UINT8 ? 1 : 0);
    return 4 + (a_fmt == FMT_E5M2 ? 2 : 0) + (b_fmt == FMT_E5M2 ? 1 : 0);
  endfunction

  function automatic lane_value_t random_lane();
    lane_value_t value;
    for (int word = 0; word < 3; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  string pair_name[PAIRS] = '{
      "int8 x int8",
      "int8 x uint8",
      "uint8 x int8",
      "uint8 x uint8",
      "e4m3 x e4m3",
      "e4m3 x e5m2",
      "e5m2 x e4m3",
      "e5m2 x e5m2",
      "unused",
      "e2m1 x e2m1"
  };

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned pair_count[PAIRS];
  int unsigned special_count = 0;
  int unsigned bank_count[2];

  initial begin
    #(10 * WATCHDOG);
    $display("ERROR watchdog expired");
    $fatal(1);
  end

  initial begin
    logic [7:0] model_wt[2];
    jm_in_fmt_e model_fmt[2];
    bit written[2];
    product_t pending;
    jm_lane_t expect_psum[PES];
    jm_pe_act_t expect_act;
    bit check_valid;
    int unsigned seed;

    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    $display("tb_pe build %s seed %0d", BUILD == JM_BUILD_LARGE ? "large" : "small", seed);

    written = '{1'b0, 1'b0};
    pending = '{
        valid: 1'b0,
        fp4: 1'b0,
        value: '0,
        fp4_sum: '0,
        nan: 1'b0,
        pinf: 1'b0,
        ninf: 1'b0
    };
    check_valid = 1'b0;
    act = '0;
    wt_valid = 1'b0;
    wt_bank = 1'b0;
    wt_fmt = FMT_INT8;
    wt_data = '0;
    psum_in = '0;

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // new inputs for this cycle
      act = '0;
      if (written[0] || written[1]) begin
        act.valid = ($urandom_range(9) != 0);
        act.bank  = 1'($urandom);
        if (!written[act.bank]) act.bank = !act.bank;
        act.a_fmt = partner_fmt(model_fmt[act.bank]);
        act.data  = random_code(act.a_fmt);
        act.split = 1'($urandom);
      end
      wt_valid = ($urandom_range(3) == 0) || !(written[0] && written[1]);
      wt_bank = 1'($urandom);
      wt_fmt = random_fmt();
      wt_data = random_code(wt_fmt);
      psum_in.value = ($urandom_range(9) == 0) ? '0 : random_lane();
      psum_in.nan = ($urandom_range(19) == 0);
      psum_in.pinf = ($urandom_range(19) == 0);
      psum_in.ninf = ($urandom_range(19) == 0);

      for (int index = 0; index < PES; index++) begin
        expect_psum[index] = model_psum(psum_in, pending, pe_row(index));
      end
      expect_act = act;

      @(posedge clk);
      #1;

      // outputs after the edge
      for (int index = 0; index < PES; index++) begin
        checks++;
        if (psum_out[index] !== expect_psum[index]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR cycle %0d pe row %0d psum %h expected %h", cycle, pe_row(index),
                     psum_out[index], expect_psum[index]);
          end
        end
        if (act_out[index].valid !== expect_act.valid ||
            (expect_act.valid && act_out[index] !== expect_act)) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR cycle %0d pe row %0d activation %h expected %h", cycle, pe_row(index),
                     act_out[index], expect_act);
          end
        end
      end

      // product of this cycle's element with the weight before this cycle's write
      pending.valid = 1'b0;
      if (act.valid) begin
        pending = model_product(act.a_fmt, act.data, model_fmt[act.bank], model_wt[act.bank]);
        pair_count[pair_index(act.a_fmt, model_fmt[act.bank])]++;
        bank_count[act.bank]++;
        if (pending.nan || pending.pinf || pending.ninf) special_count++;
      end
      if (wt_valid) begin
        model_wt[wt_bank]  = wt_data;
        model_fmt[wt_bank] = wt_fmt;
        written[wt_bank]   = 1'b1;
      end
    end

    for (int pair = 0; pair < PAIRS; pair++) begin
      if (pair != 8) $display("  %-14s %0d products", pair_name[pair], pair_count[pair]);
    end
    $display("  special products %0d, bank 0 %0d, bank 1 %0d", special_count, bank_count[0],
             bank_count[1]);
    if (errors == 0) begin
      $display("PASS tb_pe %0d checks", checks);
    end else begin
      $display("FAIL tb_pe %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule
