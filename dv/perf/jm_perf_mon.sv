module jm_perf_mon
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic row_launch,

    input logic feed_pass_valid,
    input logic feed_pass_loaded,
    input logic feed_writer_on_pass,
    input logic feed_wt_line_valid,
    input logic feed_act_row_valid,

    input logic [1:0] walk_state,
    input logic       walk_take_blocked_acc,
    input logic       walk_take_blocked_c,
    input logic       walk_tile_blocked,
    input logic       walk_group_valid,
    input logic       walk_group_waiting,

    input logic       group_busy,
    input logic       group_credit_wait,
    input logic       group_request_wait,
    input logic [2:0] seq_state
);

  // cause codes, shared with the harness (jm_perf.h)
  typedef enum int {
    IDLE_ACTIVE,
    IDLE_A_ROW,
    IDLE_WT_TILE,
    IDLE_WT_LOAD,
    IDLE_LAUNCH,
    IDLE_ACC_HALF,
    IDLE_C_STORE,
    IDLE_STAGING_CREDIT,
    IDLE_GROUP_LANDED,
    IDLE_REQUEST_QUEUE,
    IDLE_PASS_HANDOFF,
    IDLE_START,
    IDLE_TAIL
  } idle_cause_e;

  localparam logic [1:0] WALK_WAIT = 2'd0;
  localparam logic [1:0] WALK_TAKE = 2'd1;
  localparam logic [2:0] SEQ_RUN = 3'd4;

  import "DPI-C" function void jm_perf_cycle(input int cause);

  idle_cause_e cause;
  idle_cause_e cause_q;
  logic launched_q;

  // rows launched since the engine was last idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= 1'b0;
    end else if (!busy) begin
      launched_q <= 1'b0;
    end else if (row_launch) begin
      launched_q <= 1'b1;
    end
  end

  always_comb begin
    if (feed_pass_valid) begin
      if (!feed_pass_loaded) begin
        cause = (feed_writer_on_pass && feed_wt_line_valid) ? IDLE_WT_LOAD : IDLE_WT_TILE;
      end else begin
        cause = feed_act_row_valid ? IDLE_LAUNCH : IDLE_A_ROW;
      end
    end else if (walk_state == WALK_TAKE) begin
      cause = walk_take_blocked_acc ? IDLE_ACC_HALF :
          walk_take_blocked_c ? IDLE_C_STORE : IDLE_PASS_HANDOFF;
    end else if (walk_tile_blocked) begin
      cause = IDLE_C_STORE;
    end else if (walk_state != WALK_WAIT) begin
      cause = IDLE_PASS_HANDOFF;
    end else if (walk_group_valid) begin
      cause = walk_group_waiting ? IDLE_GROUP_LANDED : IDLE_PASS_HANDOFF;
    end else if (group_credit_wait) begin
      cause = IDLE_STAGING_CREDIT;
    end else if (group_request_wait) begin
      cause = IDLE_REQUEST_QUEUE;
    end else if (group_busy) begin
      cause = IDLE_PASS_HANDOFF;
    end else if (seq_state == SEQ_RUN || launched_q) begin
      cause = IDLE_TAIL;
    end else begin
      cause = IDLE_START;
    end
  end

  // the launch register presents a row one cycle after its decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= IDLE_START;
    end else begin
      cause_q <= cause;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && busy) begin
      jm_perf_cycle(row_launch ? IDLE_ACTIVE : cause_q);
    end
  end

endmodule
