module jm_vpu_vec #(
    parameter int unsigned COLS = 64,
    parameter int unsigned LANES = 16,
    parameter int unsigned LINE_BYTES = 64,
    parameter int unsigned LINE_ADDR_W = 14,
    localparam int unsigned VEC_LINES = COLS * 4 / LINE_BYTES,
    localparam int unsigned LINE_W = (VEC_LINES > 1) ? $clog2(VEC_LINES) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // one request per drain, in drain order
    input  logic                   req_valid,
    output logic                   req_ready,
    input  logic                   req_cmd_first,
    input  logic                   req_scale,
    input  logic                   req_bias,
    input  logic [       LINE_W:0] req_lines,
    input  logic [LINE_ADDR_W-1:0] req_scale_line,
    input  logic [LINE_ADDR_W-1:0] req_bias_line,

    // buffer of each drain, in drain order
    output logic buf_valid,
    input  logic buf_ready,
    output logic buf_index,

    input logic release_valid,
    input logic release_index,

    output logic                   rd_valid,
    input  logic                   rd_ready,
    output logic [LINE_ADDR_W-1:0] rd_line,

    input logic                          rsp_valid,
    input logic [LINE_BYTES/4-1:0][31:0] rsp_data,

    input  logic                                lookup_index,
    input  logic [$clog2(COLS/LANES)-1:0]       lookup_beat,
    output logic [             LANES-1:0][31:0] lookup_scale,
    output logic [             LANES-1:0][31:0] lookup_bias,

    output logic busy
);

  localparam int unsigned WORDS = LINE_BYTES / 4;
  localparam int unsigned COUNT_W = $clog2(2 * VEC_LINES + 1);
  localparam int unsigned USERS_W = 3;

  typedef struct packed {
    logic scale;
    logic bias;
    logic [LINE_W:0] lines;
    logic [LINE_ADDR_W-1:0] scale_line;
    logic [LINE_ADDR_W-1:0] bias_line;
  } tag_t;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_WAIT = 2'd1,
    ST_LOAD = 2'd2,
    ST_PUSH = 2'd3
  } state_e;

  state_e state_q;
  tag_t request;
  tag_t [1:0] tag_q;
  logic [1:0] tag_valid_q;
  logic last_q;
  logic target_q;
  logic [COUNT_W-1:0] issued_q;
  logic [COUNT_W-1:0] returned_q;
  logic [COUNT_W-1:0] total_q;
  logic [1:0][USERS_W-1:0] users_q;
  logic push;
  logic reuse;
  logic [1:0][COLS-1:0][31:0] scale_q;
  logic [1:0][COLS-1:0][31:0] bias_q;
  logic fifo_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign request.scale = req_scale;
  assign request.bias = req_bias;
  assign request.lines = (req_scale || req_bias) ? req_lines : '0;
  assign request.scale_line = req_scale ? req_scale_line : '0;
  assign request.bias_line = req_bias ? req_bias_line : '0;

  // Lines are reused only within one matmul, whose vectors the scoreboard holds until it
  // completes. The first drain of a command always reloads, because a load can rewrite the
  // vectors between two matmuls while the post-processor stays busy.
  assign reuse = (!req_scale && !req_bias) ||
      (!req_cmd_first && tag_valid_q[last_q] && tag_q[last_q] == request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      tag_q <= '0;
      tag_valid_q <= '0;
      last_q <= 1'b0;
      target_q <= 1'b0;
      issued_q <= '0;
      returned_q <= '0;
      total_q <= '0;
    end else if (flush) begin
      state_q <= ST_IDLE;
      tag_valid_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (req_valid) begin
            target_q <= reuse ? last_q : !last_q;
            state_q  <= reuse ? ST_PUSH : ST_WAIT;
            if (req_cmd_first) begin
              tag_valid_q <= '0;
            end
          end
        end
        ST_WAIT: begin
          if (users_q[target_q] == '0) begin
            tag_valid_q[target_q] <= 1'b0;
            issued_q <= '0;
            returned_q <= '0;
            total_q <= (req_scale ? COUNT_W'(req_lines) : '0) + (req_bias ? COUNT_W'(req_lines) : '0);
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (rd_valid && rd_ready) begin
            issued_q <= issued_q + 1'b1;
          end
          if (rsp_valid) begin
            returned_q <= returned_q + 1'b1;
          end
          if (returned_q == total_q) begin
            tag_q[target_q] <= request;
            tag_valid_q[target_q] <= 1'b1;
            last_q <= target_q;
            state_q <= ST_PUSH;
          end
        end
        default: begin
          if (fifo_in_ready) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign req_ready = (state_q == ST_PUSH) && fifo_in_ready;
  assign push = req_ready;

  // scale lines first, then bias lines
  always_comb begin
    logic [COUNT_W-1:0] scale_lines;

    scale_lines = req_scale ? COUNT_W'(req_lines) : '0;
    rd_valid = (state_q == ST_LOAD) && (issued_q != total_q);
    if (issued_q < scale_lines) begin
      rd_line = req_scale_line + LINE_ADDR_W'(issued_q);
    end else begin
      rd_line = req_bias_line + LINE_ADDR_W'(issued_q - scale_lines);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_LOAD && rsp_valid) begin
      logic [COUNT_W-1:0] scale_lines;
      logic [ LINE_W-1:0] line;

      scale_lines = req_scale ? COUNT_W'(req_lines) : '0;
      if (returned_q < scale_lines) begin
        line = LINE_W'(returned_q);
        scale_q[target_q][32'(line)*WORDS+:WORDS] <= rsp_data;
      end else begin
        line = LINE_W'(returned_q - scale_lines);
        bias_q[target_q][32'(line)*WORDS+:WORDS] <= rsp_data;
      end
    end
  end

  // drains holding each buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      users_q <= '0;
    end else if (flush) begin
      users_q <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if ((push && target_q == 1'(index)) && !(release_valid && release_index == 1'(index))) begin
          users_q[index] <= users_q[index] + 1'b1;
        end else if (!(push && target_q == 1'(index)) && release_valid &&
            release_index == 1'(index)) begin
          users_q[index] <= users_q[index] - 1'b1;
        end
      end
    end
  end

  jm_fifo #(
      .T    (logic),
      .DEPTH(2)
  ) u_buf_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (target_q),
      .out_valid(buf_valid),
      .out_ready(buf_ready),
      .out_data (buf_index),
      .count    (fifo_count)
  );

  assign lookup_scale = scale_q[lookup_index][32'(lookup_beat)*LANES+:LANES];
  assign lookup_bias = bias_q[lookup_index][32'(lookup_beat)*LANES+:LANES];

  assign busy = (state_q != ST_IDLE) || buf_valid || (users_q != '0);

endmodule
