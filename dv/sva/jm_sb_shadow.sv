module jm_sb_shadow #(
    parameter  int unsigned ID_W     = 3,
    parameter  int unsigned REGION_W = 3,
    parameter  int unsigned ADDR_W   = 20,
    parameter  int unsigned RELEASES = 2,
    parameter  int unsigned SEQ_W    = 32,
    localparam int unsigned IDS      = 1 << ID_W,
    localparam int unsigned REGIONS  = 1 << REGION_W
) (
    input logic clk,
    input logic rst_n,

    input logic                reg_take,
    input logic [    ID_W-1:0] reg_id,
    input logic [REGION_W-1:0] reg_region,
    input logic                reg_used,
    input logic                reg_write,
    input logic [  ADDR_W-1:0] reg_base,
    input logic [    ADDR_W:0] reg_end,
    input logic                reg_last,

    input logic [RELEASES-1:0]               release_valid,
    input logic [RELEASES-1:0][    ID_W-1:0] release_id,
    input logic [RELEASES-1:0]               release_all,
    input logic [RELEASES-1:0][REGION_W-1:0] release_region,

    input logic           flush_valid,
    input logic [IDS-1:0] flush_ids,

    output logic [IDS-1:0] live,
    output logic [IDS-1:0] complete,
    output logic [IDS-1:0] raw,
    output logic [IDS-1:0] war,
    output logic [IDS-1:0] waw,
    output logic [IDS-1:0] eligible,
    output logic [    7:0] used_ranges
);

  // one slot per command and region, age from a running sequence number
  logic [IDS-1:0] live_q;
  logic [IDS-1:0] complete_q;
  logic [IDS-1:0][SEQ_W-1:0] seq_q;
  logic [SEQ_W-1:0] next_seq_q;
  logic [IDS-1:0][REGIONS-1:0] held_q;
  logic [IDS-1:0][REGIONS-1:0] write_q;
  logic [IDS-1:0][REGIONS-1:0][ADDR_W-1:0] base_q;
  logic [IDS-1:0][REGIONS-1:0][ADDR_W:0] end_q;

  // a command may be released and its id registered again in one cycle, a flush wins
  logic [IDS-1:0] released;
  logic [IDS-1:0] live_now;

  always_comb begin
    released = '0;
    for (int r = 0; r < RELEASES; r++) begin
      if (release_valid[r] && release_all[r]) begin
        released[release_id[r]] = 1'b1;
      end
    end
  end

  assign live_now = live_q & ~released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      complete_q <= '0;
      seq_q <= '0;
      next_seq_q <= '0;
      held_q <= '0;
      write_q <= '0;
      base_q <= '0;
      end_q <= '0;
    end else begin
      for (int r = 0; r < RELEASES; r++) begin
        if (release_valid[r] && !release_all[r]) begin
          held_q[release_id[r]][release_region[r]] <= 1'b0;
        end
      end
      for (int i = 0; i < IDS; i++) begin
        if (released[i]) begin
          live_q[i] <= 1'b0;
          complete_q[i] <= 1'b0;
          held_q[i] <= '0;
        end
      end
      if (reg_take) begin
        if (!live_now[reg_id]) begin
          live_q[reg_id] <= 1'b1;
          seq_q[reg_id]  <= next_seq_q;
          next_seq_q     <= next_seq_q + 1'b1;
        end
        if (reg_last) begin
          complete_q[reg_id] <= 1'b1;
        end
        if (reg_used) begin
          held_q[reg_id][reg_region]  <= 1'b1;
          write_q[reg_id][reg_region] <= reg_write;
          base_q[reg_id][reg_region]  <= reg_base;
          end_q[reg_id][reg_region]   <= reg_end;
        end
      end
      for (int i = 0; i < IDS; i++) begin
        if (flush_valid && flush_ids[i]) begin
          live_q[i] <= 1'b0;
          complete_q[i] <= 1'b0;
          held_q[i] <= '0;
        end
      end
    end
  end

  // hazards against every older command
  always_comb begin
    raw = '0;
    war = '0;
    waw = '0;
    used_ranges = '0;
    for (int mine = 0; mine < IDS; mine++) begin
      for (int a = 0; a < REGIONS; a++) begin
        if (live_q[mine] && held_q[mine][a]) begin
          used_ranges = used_ranges + 1'b1;
        end
        for (int other = 0; other < IDS; other++) begin
          for (int b = 0; b < REGIONS; b++) begin
            if (live_q[mine] && live_q[other] && (seq_q[other] < seq_q[mine]) &&
                held_q[mine][a] && held_q[other][b] &&
                ({1'b0, base_q[mine][a]} < end_q[other][b]) &&
                ({1'b0, base_q[other][b]} < end_q[mine][a])) begin
              if (!write_q[mine][a] && write_q[other][b]) raw[mine] = 1'b1;
              if (write_q[mine][a] && !write_q[other][b]) war[mine] = 1'b1;
              if (write_q[mine][a] && write_q[other][b]) waw[mine] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign live = live_q;
  assign complete = complete_q;
  assign eligible = live_q & complete_q & ~raw & ~war & ~waw;

endmodule
