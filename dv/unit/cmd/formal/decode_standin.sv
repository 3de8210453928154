// stands in for jm_cmd_decode in the proof, the kind and a few fields taken from the raw bits
module jm_cmd_decode
  import jm_pkg::*;
  import jm_cmd_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic flush,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic        in_valid,
    output logic        in_ready,
    input  jm_cmd_raw_t in_cmd,

    output logic        out_valid,
    input  logic        out_ready,
    output jm_cmd_dec_t out_cmd
);

  assign out_valid = in_valid;
  assign in_ready  = out_ready;

  // raw bits: kind [2:0], value [4:3], mem_write [5], sem [6], range used [7]
  always_comb begin
    out_cmd = '0;
    out_cmd.slot = in_cmd.slot;
    out_cmd.tag = TAG_W'(in_cmd.slot);
    out_cmd.kind = jm_cmd_kind_e'(in_cmd.data[2:0]);
    out_cmd.value = 32'(in_cmd.data[4:3]);
    out_cmd.mem_write = in_cmd.data[5];
    out_cmd.sem = SEM_IDX_W'(in_cmd.data[6]);
    out_cmd.ranges[0].used = in_cmd.data[7];
    out_cmd.ranges[0].range_end = 1;
    out_cmd.cause = (out_cmd.kind == KIND_FAIL) ? CAUSE_OPCODE : CAUSE_NONE;
    out_cmd.dma.job.slot = in_cmd.slot;
    out_cmd.mm.job.slot = in_cmd.slot;
    out_cmd.pp.job.slot = in_cmd.slot;
  end

endmodule
