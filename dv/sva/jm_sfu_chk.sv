module jm_sfu_chk
  import jm_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic       [LANES-1:0]       vpu_sfu_valid_s0,
    input jm_sfu_fn_e [LANES-1:0]       vpu_sfu_fn_s0,
    input logic       [LANES-1:0][31:0] vpu_sfu_arg_s0,
    input logic       [LANES-1:0]       sfu_vpu_valid_o,
    input logic       [LANES-1:0][31:0] sfu_vpu_result_o
);

  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  logic [$clog2(SFU_LATENCY+1)-1:0] cycles;
  logic settled;

  // results are checked once the pipeline holds only arguments from after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (!settled) begin
      cycles <= cycles + 1'b1;
    end
  end

  assign settled = cycles == $bits(cycles)'(SFU_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sfu_vpu_valid_o));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // fixed latency, no stall
    assert property (@(posedge clk) disable iff (!rst_n)
        settled |-> sfu_vpu_valid_o[lane] == $past(vpu_sfu_valid_s0[lane], SFU_LATENCY))
    else $error("lane %0d: valid out of step with its argument", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        sfu_vpu_valid_o[lane] |-> !$isunknown(sfu_vpu_result_o[lane]));

    // pass-through and canonical NaN
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && sfu_vpu_valid_o[lane] && $past(vpu_sfu_fn_s0[lane], SFU_LATENCY) == SFU_NONE
        |-> sfu_vpu_result_o[lane] == $past(vpu_sfu_arg_s0[lane], SFU_LATENCY))
    else $error("lane %0d: SFU_NONE changed its argument", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        settled && sfu_vpu_valid_o[lane] && $past(vpu_sfu_fn_s0[lane], SFU_LATENCY) != SFU_NONE
            && $past(vpu_sfu_arg_s0[lane][30:23], SFU_LATENCY) == 8'hFF
            && $past(vpu_sfu_arg_s0[lane][22:0], SFU_LATENCY) != '0
        |-> sfu_vpu_result_o[lane] == CANONICAL_NAN)
    else $error("lane %0d: NaN argument without the canonical NaN", lane);
  end

endmodule
