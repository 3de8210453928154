module jm_seq_release
  import jm_pkg::*;
  import jm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic stop,

    input  logic                cmd_last_pass,
    input  logic [CMD_ID_W-1:0] cmd_id,
    input  logic                pass_handed,
    input  logic [ COUNT_W-1:0] rows_mark,
    input  logic [ COUNT_W-1:0] rows_launched,
    input  logic                feed_seq_wt_loaded,
    output logic                room,

    output jm_release_t [SEQ_RELEASES-1:0] seq_sb_release
);

  localparam int unsigned MARK_DEPTH = 4;
  localparam int unsigned SIDE_A = 0;
  localparam int unsigned SIDE_B = 1;

  typedef logic [COUNT_W-1:0] mark_t;

  typedef struct packed {
    logic [CMD_ID_W-1:0] id;
    mark_t mark;
  } pending_t;

  logic flush;
  mark_t passes_handed_q;
  mark_t passes_loaded_q;
  mark_t [SEQ_RELEASES-1:0] progress;
  pending_t [SEQ_RELEASES-1:0] push_entry;
  logic [SEQ_RELEASES-1:0][SB_REGION_W-1:0] first_region;
  logic [SEQ_RELEASES-1:0][SB_REGION_W-1:0] second_region;

  // a failed command keeps its ranges until the abort
  assign flush = abort || stop;

  // weight tiles handed and loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_handed_q <= '0;
      passes_loaded_q <= '0;
    end else if (abort) begin
      passes_handed_q <= '0;
      passes_loaded_q <= '0;
    end else begin
      if (pass_handed) begin
        passes_handed_q <= passes_handed_q + 1'b1;
      end
      if (feed_seq_wt_loaded) begin
        passes_loaded_q <= passes_loaded_q + 1'b1;
      end
    end
  end

  assign push_entry[SIDE_A] = '{id: cmd_id, mark: rows_mark};
  assign push_entry[SIDE_B] = '{id: cmd_id, mark: passes_handed_q + 1'b1};
  assign progress[SIDE_A] = rows_launched;
  assign progress[SIDE_B] = passes_loaded_q;
  assign first_region[SIDE_A] = REGION_MM_A;
  assign first_region[SIDE_B] = REGION_MM_B;
  assign second_region[SIDE_A] = REGION_MM_A_SCALE;
  assign second_region[SIDE_B] = REGION_MM_B_SCALE;

  // A is released at the last row launch, B at the last weight load, each with its scales
  logic [SEQ_RELEASES-1:0] side_room;

  for (genvar side = 0; side < SEQ_RELEASES; side++) begin : g_side
    logic head_valid;
    pending_t head;
    logic reached;
    logic fire;
    logic second_q;
    jm_release_t release_q;
    mark_t distance;
    logic [$clog2(MARK_DEPTH+1)-1:0] level;

    jm_fifo #(
        .T    (pending_t),
        .DEPTH(MARK_DEPTH)
    ) u_mark_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (cmd_last_pass && !flush),
        .in_ready (side_room[side]),
        .in_data  (push_entry[side]),
        .out_valid(head_valid),
        .out_ready(fire && second_q),
        .out_data (head),
        .count    (level)
    );

    // the counters wrap, so the mark is reached when the difference is not negative
    assign distance = progress[side] - head.mark;
    assign reached = !distance[COUNT_W-1];
    assign fire = head_valid && reached && !flush;

    // two beats on consecutive cycles, the operand region and then its scales
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_q  <= 1'b0;
        release_q <= '0;
      end else if (flush) begin
        second_q  <= 1'b0;
        release_q <= '0;
      end else begin
        if (fire || release_q.valid) begin
          release_q.valid <= fire;
        end
        if (fire) begin
          second_q <= !second_q;
          release_q.id <= head.id;
          release_q.region <= second_q ? second_region[side] : first_region[side];
        end
      end
    end

    assign seq_sb_release[side] = release_q;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_level;
    assign unused_level = ^level;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign room = &side_room;

endmodule
