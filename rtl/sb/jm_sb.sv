module jm_sb #(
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

    // registration, one range a beat in ring order
    input  logic                cmd_sb_reg_valid,
    output logic                sb_cmd_reg_ready,
    input  logic [    ID_W-1:0] cmd_sb_reg_id,
    input  logic [REGION_W-1:0] cmd_sb_reg_region,
    input  logic                cmd_sb_reg_used,
    input  logic                cmd_sb_reg_write,
    input  logic [  ADDR_W-1:0] cmd_sb_reg_base,
    input  logic [    ADDR_W:0] cmd_sb_reg_end,
    input  logic                cmd_sb_reg_last,

    input logic            cmd_sb_oldest_valid,
    input logic [ID_W-1:0] cmd_sb_oldest_id,

    // release of a whole command or of one region
    input logic [RELEASES-1:0]               unit_sb_release_valid,
    input logic [RELEASES-1:0][    ID_W-1:0] unit_sb_release_id,
    input logic [RELEASES-1:0]               unit_sb_release_all,
    input logic [RELEASES-1:0][REGION_W-1:0] unit_sb_release_region,

    input logic           cmd_sb_flush_valid,
    input logic [IDS-1:0] cmd_sb_flush_ids,

    output logic [IDS-1:0] sb_cmd_granted,
    output logic           sb_cmd_idle
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [REGION_W-1:0] region;
    logic used;
    logic write;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W:0] range_end;
    logic last;
  } beat_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [REGION_W-1:0] region;
    logic write;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W:0] range_end;
  } entry_t;

  // table state
  logic [ENTRIES-1:0] valid_q;
  entry_t [ENTRIES-1:0] entry_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] conflict_q;
  logic [IDS-1:0] live_q;
  logic [IDS-1:0] complete_q;
  logic [IDS-1:0][IDS-1:0] older_q;
  logic [IDS-1:0] grant_q;

  // registration stage
  logic s0_valid_q;
  beat_t s0_q;
  logic s0_flushed;
  logic s0_released;
  logic s0_take;
  logic s0_place;

  // releases and flush
  logic [ENTRIES-1:0] entry_clear;
  logic [IDS-1:0] id_clear;

  always_comb begin
    entry_clear = '0;
    id_clear = cmd_sb_flush_valid ? cmd_sb_flush_ids : '0;
    for (int r = 0; r < RELEASES; r++) begin
      if (unit_sb_release_valid[r] && unit_sb_release_all[r]) begin
        id_clear[unit_sb_release_id[r]] = 1'b1;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (id_clear[entry_q[e].id]) begin
        entry_clear[e] = 1'b1;
      end
      for (int r = 0; r < RELEASES; r++) begin
        if (unit_sb_release_valid[r] && !unit_sb_release_all[r] &&
            unit_sb_release_id[r] == entry_q[e].id &&
            unit_sb_release_region[r] == entry_q[e].region) begin
          entry_clear[e] = 1'b1;
        end
      end
    end
  end

  // free entry and reservation
  logic [COUNT_W-1:0] free_count;
  logic [ENTRIES-1:0] free_pick;
  logic s0_oldest;
  logic entry_available;

  always_comb begin
    free_count = '0;
    free_pick  = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_count = free_count + 1'b1;
        free_pick  = ENTRIES'(1) << e;
      end
    end
  end

  // the oldest command may take the reserved entries, so it can always place its ranges
  assign s0_oldest = cmd_sb_oldest_valid && (cmd_sb_oldest_id == s0_q.id);
  assign entry_available = (free_count > COUNT_W'(RESERVED)) || (s0_oldest && (free_count != '0));

  // a range still waiting here when its command or region is released is dropped, so no
  // entry outlives its release
  always_comb begin
    s0_released = 1'b0;
    for (int r = 0; r < RELEASES; r++) begin
      if (unit_sb_release_valid[r] && !unit_sb_release_all[r] &&
          unit_sb_release_id[r] == s0_q.id && unit_sb_release_region[r] == s0_q.region) begin
        s0_released = 1'b1;
      end
    end
  end

  assign s0_flushed = id_clear[s0_q.id];
  assign s0_take = s0_valid_q && (!s0_q.used || entry_available || s0_flushed || s0_released);
  assign s0_place = s0_take && s0_q.used && !s0_flushed && !s0_released;
  assign sb_cmd_reg_ready = !s0_valid_q || s0_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s0_q <= '0;
    end else if (sb_cmd_reg_ready) begin
      s0_valid_q <= cmd_sb_reg_valid && !(cmd_sb_flush_valid && cmd_sb_flush_ids[cmd_sb_reg_id]);
      s0_q <= '{
          id: cmd_sb_reg_id,
          region: cmd_sb_reg_region,
          used: cmd_sb_reg_used,
          write: cmd_sb_reg_write,
          base: cmd_sb_reg_base,
          range_end: cmd_sb_reg_end,
          last: cmd_sb_reg_last
      };
    end
  end

  // comparators against every entry
  logic [IDS-1:0] s0_older_ids;
  logic [ENTRIES-1:0] hazard;
  logic [ENTRIES-1:0] from_older;

  assign s0_older_ids = live_q[s0_q.id] ? older_q[s0_q.id] : (live_q & ~(IDS'(1) << s0_q.id));

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hazard[e] = valid_q[e] && (entry_q[e].id != s0_q.id) && (s0_q.write || entry_q[e].write) &&
          ({1'b0, s0_q.base} < entry_q[e].range_end) &&
          ({1'b0, entry_q[e].base} < s0_q.range_end);
      from_older[e] = s0_older_ids[entry_q[e].id];
    end
  end

  // table update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      conflict_q <= '0;
    end else begin
      valid_q <= valid_q & ~entry_clear;
      for (int e = 0; e < ENTRIES; e++) begin
        if (s0_place && free_pick[e]) begin
          valid_q[e] <= 1'b1;
          conflict_q[e] <= hazard & from_older;
          for (int other = 0; other < ENTRIES; other++) begin
            conflict_q[other][e] <= hazard[other] && !from_older[other];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (s0_place && free_pick[e]) begin
        entry_q[e] <= '{
            id: s0_q.id,
            region: s0_q.region,
            write: s0_q.write,
            base: s0_q.base,
            range_end: s0_q.range_end
        };
      end
    end
  end

  // command age, a command that becomes live is younger than every live one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      complete_q <= '0;
      older_q <= '0;
    end else begin
      if (s0_take && !s0_flushed) begin
        live_q[s0_q.id] <= 1'b1;
        if (s0_q.last) begin
          complete_q[s0_q.id] <= 1'b1;
        end
        if (!live_q[s0_q.id]) begin
          older_q[s0_q.id] <= s0_older_ids;
          for (int i = 0; i < IDS; i++) begin
            older_q[i][s0_q.id] <= 1'b0;
          end
        end
      end
      for (int i = 0; i < IDS; i++) begin
        if (id_clear[i]) begin
          live_q[i] <= 1'b0;
          complete_q[i] <= 1'b0;
        end
      end
    end
  end

  // grants
  logic [ENTRIES-1:0] entry_blocked;
  logic [IDS-1:0] id_blocked;

  always_comb begin
    id_blocked = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      entry_blocked[e] = valid_q[e] && ((conflict_q[e] & valid_q) != '0);
      if (entry_blocked[e]) begin
        id_blocked[entry_q[e].id] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= complete_q & ~id_blocked & ~id_clear;
    end
  end

  assign sb_cmd_granted = grant_q & complete_q;
  assign sb_cmd_idle = !s0_valid_q && (valid_q == '0) && (live_q == '0);

endmodule
