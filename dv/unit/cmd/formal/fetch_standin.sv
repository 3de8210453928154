// stands in for jm_cmd_fetch in the proof, one command per R beat from the harness
module jm_cmd_fetch
  import jm_pkg::*;
  import jm_cmd_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input logic                  run,
    input logic                  restart,
    input logic [    SLOT_W-1:0] restart_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_ADDR_W-1:0] ring_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [    SLOT_W-1:0] ring_mask,
    input logic [    SLOT_W-1:0] tail,

    output logic                   cmd_axi_ar_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   cmd_axi_ar_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output jm_axi_addr_t           cmd_axi_ar,
    input  logic                   axi_cmd_r_valid,
    output logic                   axi_cmd_r_ready,
    input  jm_cfg#(BUILD)::axi_r_t axi_cmd_r,

    output logic        fetch_valid,
    input  logic        fetch_ready,
    output jm_cmd_raw_t fetch_cmd,

    output logic [SLOT_W-1:0] fetch_slot,
    output logic              fetch_outstanding
);

  logic [SLOT_W-1:0] slot_q;

  assign cmd_axi_ar_valid = 1'b0;
  assign cmd_axi_ar = '0;
  assign fetch_outstanding = 1'b0;
  assign fetch_slot = slot_q;

  assign fetch_valid = run && !restart && axi_cmd_r_valid && (slot_q != tail);
  assign axi_cmd_r_ready = fetch_valid && fetch_ready;

  always_comb begin
    fetch_cmd = '0;
    fetch_cmd.slot = slot_q;
    fetch_cmd.data = CMD_BITS'(axi_cmd_r.data);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (restart) begin
      slot_q <= restart_slot;
    end else if (fetch_valid && fetch_ready) begin
      slot_q <= (slot_q + 1'b1) & ring_mask;
    end
  end

endmodule
