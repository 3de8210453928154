module jm_cmd_ranges
  import jm_pkg::*;
  import jm_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic                     in_valid,
    output logic                     in_ready,
    input  logic      [CMD_ID_W-1:0] in_id,
    input  jm_range_t [  RANGES-1:0] in_ranges,

    output logic                   cmd_sb_reg_valid,
    input  logic                   sb_cmd_reg_ready,
    output logic [   CMD_ID_W-1:0] cmd_sb_reg_id,
    output logic [   REGION_W-1:0] cmd_sb_reg_region,
    output logic                   cmd_sb_reg_used,
    output logic                   cmd_sb_reg_write,
    output logic [SPAD_ADDR_W-1:0] cmd_sb_reg_base,
    output logic [  SPAD_ADDR_W:0] cmd_sb_reg_end,
    output logic                   cmd_sb_reg_last
);

  logic active_q;
  logic [CMD_ID_W-1:0] id_q;
  logic [RANGES-1:0] left_q;
  jm_range_t [RANGES-1:0] ranges_q;
  logic [RANGES-1:0] in_used;
  logic [REGION_W-1:0] pick;
  logic [RANGES-1:0] left_next;
  logic beat_fire;
  logic take;

  // lowest range still to send
  always_comb begin
    pick = '0;
    for (int r = RANGES - 1; r >= 0; r--) begin
      if (left_q[r]) begin
        pick = REGION_W'(r);
      end
    end
  end

  assign left_next = left_q & ~(RANGES'(1) << pick);
  assign beat_fire = active_q && sb_cmd_reg_ready;
  assign in_ready  = !flush && (!active_q || (beat_fire && (left_next == '0)));
  assign take      = in_valid && in_ready;

  always_comb begin
    for (int r = 0; r < RANGES; r++) begin
      in_used[r] = in_ranges[r].used;
    end
  end

  // a command without a range still sends one beat, with used at 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      left_q   <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
      left_q   <= '0;
    end else if (take) begin
      active_q <= 1'b1;
      left_q   <= (in_used == '0) ? RANGES'(1) : in_used;
    end else if (beat_fire) begin
      left_q <= left_next;
      if (left_next == '0) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      id_q     <= in_id;
      ranges_q <= in_ranges;
    end
  end

  assign cmd_sb_reg_valid  = active_q;
  assign cmd_sb_reg_id     = id_q;
  assign cmd_sb_reg_region = pick;
  assign cmd_sb_reg_used   = ranges_q[pick].used;
  assign cmd_sb_reg_write  = ranges_q[pick].write;
  assign cmd_sb_reg_base   = ranges_q[pick].base;
  assign cmd_sb_reg_end    = ranges_q[pick].range_end;
  assign cmd_sb_reg_last   = (left_next == '0);

endmodule
