module jm_sb_chk #(
    parameter  int unsigned ENTRIES  = 16,
    parameter  int unsigned RESERVED = 2,
    parameter  int unsigned ID_W     = 3,
    parameter  int unsigned REGION_W = 3,
    parameter  int unsigned ADDR_W   = 20,
    parameter  int unsigned RELEASES = 2,
    localparam int unsigned IDS      = 1 << ID_W
) (
    input logic clk,
    input logic rst_n,

    input logic                cmd_sb_reg_valid,
    input logic                sb_cmd_reg_ready,
    input logic [    ID_W-1:0] cmd_sb_reg_id,
    input logic [REGION_W-1:0] cmd_sb_reg_region,
    input logic                cmd_sb_reg_used,
    input logic                cmd_sb_reg_write,
    input logic [  ADDR_W-1:0] cmd_sb_reg_base,
    input logic [    ADDR_W:0] cmd_sb_reg_end,
    input logic                cmd_sb_reg_last,

    input logic [RELEASES-1:0]               unit_sb_release_valid,
    input logic [RELEASES-1:0][    ID_W-1:0] unit_sb_release_id,
    input logic [RELEASES-1:0]               unit_sb_release_all,
    input logic [RELEASES-1:0][REGION_W-1:0] unit_sb_release_region,

    input logic           cmd_sb_flush_valid,
    input logic [IDS-1:0] cmd_sb_flush_ids,

    input logic [IDS-1:0] sb_cmd_granted,

    input logic s0_valid,
    input logic s0_used,
    input logic s0_oldest,
    input logic s0_take,
    input logic free_any,
    input logic free_last
);

  // grant latency from the last accepted range or the last release
  localparam int unsigned GRANT_LATENCY = 2;

  logic [IDS-1:0] complete;
  logic [IDS-1:0] raw;
  logic [IDS-1:0] war;
  logic [IDS-1:0] waw;
  logic [IDS-1:0] eligible;
  logic [7:0] used_ranges;
  logic roomy;
  logic [IDS-1:0][1:0] ready_cycles_q;
  logic [IDS-1:0] cleared;

  jm_sb_shadow #(
      .ID_W    (ID_W),
      .REGION_W(REGION_W),
      .ADDR_W  (ADDR_W),
      .RELEASES(RELEASES)
  ) u_shadow (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_take      (cmd_sb_reg_valid && sb_cmd_reg_ready),
      .reg_id        (cmd_sb_reg_id),
      .reg_region    (cmd_sb_reg_region),
      .reg_used      (cmd_sb_reg_used),
      .reg_write     (cmd_sb_reg_write),
      .reg_base      (cmd_sb_reg_base),
      .reg_end       (cmd_sb_reg_end),
      .reg_last      (cmd_sb_reg_last),
      .release_valid (unit_sb_release_valid),
      .release_id    (unit_sb_release_id),
      .release_all   (unit_sb_release_all),
      .release_region(unit_sb_release_region),
      .flush_valid   (cmd_sb_flush_valid),
      .flush_ids     (cmd_sb_flush_ids),
      .live          (),
      .complete      (complete),
      .raw           (raw),
      .war           (war),
      .waw           (waw),
      .eligible      (eligible),
      .used_ranges   (used_ranges)
  );

  // every range fits outside the reserved entries
  assign roomy = used_ranges <= 8'(ENTRIES - RESERVED);

  always_comb begin
    cleared = cmd_sb_flush_valid ? cmd_sb_flush_ids : '0;
    for (int r = 0; r < RELEASES; r++) begin
      if (unit_sb_release_valid[r] && unit_sb_release_all[r]) begin
        cleared[unit_sb_release_id[r]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_cycles_q <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (!eligible[i] || !roomy || cleared[i]) begin
          ready_cycles_q[i] <= '0;
        end else if (ready_cycles_q[i] != '1) begin
          ready_cycles_q[i] <= ready_cycles_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < IDS; i++) begin : g_id
    assert property (@(posedge clk) disable iff (!rst_n) sb_cmd_granted[i] |-> complete[i])
    else $error("grant to command %0d without a complete registration", i);

    assert property (@(posedge clk) disable iff (!rst_n) sb_cmd_granted[i] |-> !raw[i])
    else $error("command %0d granted a read under an older write", i);

    assert property (@(posedge clk) disable iff (!rst_n) sb_cmd_granted[i] |-> !war[i])
    else $error("command %0d granted a write under an older read", i);

    assert property (@(posedge clk) disable iff (!rst_n) sb_cmd_granted[i] |-> !waw[i])
    else $error("command %0d granted a write under an older write", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        (eligible[i] && roomy && ready_cycles_q[i] >= 2'(GRANT_LATENCY)) |-> sb_cmd_granted[i])
    else $error("command %0d free of hazards but not granted", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        (sb_cmd_granted[i] && !cleared[i]) |=> sb_cmd_granted[i])
    else $error("grant of command %0d withdrawn", i);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_sb_reg_valid && !sb_cmd_reg_ready && !cmd_sb_flush_valid) |->
      (used_ranges > 8'(ENTRIES - RESERVED)))
  else $error("registration refused with free entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      (s0_valid && s0_used && s0_oldest && free_any) |-> s0_take)
  else $error("oldest command kept out of a free entry");

  // hazards holding a registered command
  c_blocked_raw :
  cover property (@(posedge clk) disable iff (!rst_n) (complete & raw) != '0);
  c_blocked_war :
  cover property (@(posedge clk) disable iff (!rst_n) (complete & war) != '0);
  c_blocked_waw :
  cover property (@(posedge clk) disable iff (!rst_n) (complete & waw) != '0);

  // the last free entry is always a reserved one, so only the oldest command can fill the table
  c_full_oldest_reserved :
  cover property (@(posedge clk) disable iff (!rst_n)
      s0_valid && s0_used && s0_oldest && s0_take && free_last);

endmodule
