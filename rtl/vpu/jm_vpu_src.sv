module jm_vpu_src #(
    parameter int unsigned LANES = 16,
    parameter int unsigned LINE_BYTES = 64,
    parameter int unsigned LINE_ADDR_W = 14,
    parameter int unsigned HOLD_LINES = 128,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                            start,
    input logic [                    16:0] start_rows,
    input logic [                    16:0] start_cols,
    input logic                            start_bf16,
    input logic [         LINE_ADDR_W-1:0] start_src_line,
    input logic [         LINE_ADDR_W-1:0] start_src_stride,
    input logic                            start_scale,
    input logic [         LINE_ADDR_W-1:0] start_scale_line,
    input logic                            start_bias,
    input logic [         LINE_ADDR_W-1:0] start_bias_line,
    input logic                            start_row_value,
    input logic [         LINE_ADDR_W-1:0] start_row_value_line,
    input logic [$clog2(LINE_BYTES/4)-1:0] start_row_value_word,

    output logic                   rd_valid,
    input  logic                   rd_ready,
    output logic [LINE_ADDR_W-1:0] rd_line,

    input logic                          rsp_valid,
    input logic [LINE_BYTES/4-1:0][31:0] rsp_data,

    output logic                   beat_valid,
    input  logic                   beat_ready,
    output logic [LANES-1:0][31:0] beat_values,
    output logic [LANES-1:0][31:0] beat_scale,
    output logic [LANES-1:0][31:0] beat_bias,
    output logic [     31:0]       beat_row_value,
    output logic [LANES-1:0]       beat_lane_valid,
    output logic                   beat_row_first,
    output logic                   beat_row_last,
    output logic                   beat_last,

    output logic busy
);

  localparam int unsigned WORDS = LINE_BYTES / 4;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned STREAMS = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned BEAT_SLOT_W = $clog2(2 * WORDS / LANES);
  localparam int unsigned VEC_SLOTS = WORDS / LANES;
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned HOLD_W = $clog2(HOLD_LINES);
  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_LINES + 1);

  typedef enum logic [1:0] {
    STREAM_ROW_VALUE = 2'd0,
    STREAM_SCALE = 2'd1,
    STREAM_BIAS = 2'd2,
    STREAM_SRC = 2'd3
  } stream_e;

  typedef logic [WORDS-1:0][31:0] line_t;

  function automatic logic is_vector(int unsigned stream);
    return (stream == 32'(STREAM_SCALE)) || (stream == 32'(STREAM_BIAS));
  endfunction

  // job
  logic active_q;
  logic [16:0] rows_q;
  logic [16:0] cols_q;
  logic bf16_q;
  logic [LINE_ADDR_W-1:0] src_stride_q;
  logic [STREAMS-1:0] used_q;
  logic [LINE_ADDR_W-1:0] scale_line_q;
  logic [LINE_ADDR_W-1:0] bias_line_q;
  logic [LINE_ADDR_W-1:0] row_value_line_q;
  logic [16:0] src_lines_per_row;
  logic [16:0] vec_lines_per_row;
  logic [16:0] row_value_lines;
  logic [16:0] beats_per_row;
  logic [WORD_W-1:0] row_value_word_start_q;

  // read side, per stream
  logic [STREAMS-1:0] gen_done_q;
  logic [STREAMS-1:0][16:0] gen_row_q;
  logic [STREAMS-1:0][16:0] gen_line_q;
  logic [LINE_ADDR_W-1:0] src_row_line_q;
  logic [STREAMS-1:0][COUNT_W-1:0] outstanding_q;
  logic [STREAMS-1:0] want;
  logic [STREAMS-1:0] room;
  logic [STREAMS-1:0] advance;
  logic [STREAMS-1:0] rsp_here;
  logic [STREAMS-1:0][LINE_ADDR_W-1:0] want_line;
  stream_e pick;
  logic take;
  logic [STREAMS-1:0] pop;
  logic [STREAMS-1:0] head_valid;
  line_t [STREAMS-1:0] head;
  logic [STREAMS-1:0][COUNT_W-1:0] fifo_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // the read credit keeps room for every response
  logic [STREAMS-1:0] fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  stream_e rsp_stream;
  logic id_in_ready;
  logic id_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEPTH+1)-1:0] id_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // vector lines held for the rows after the first
  logic [16:0] held_lines;
  logic [STREAMS-1:0] from_hold;
  logic [STREAMS-1:0] hold_rd;
  logic [STREAMS-1:0] hold_wr;
  logic [STREAMS-1:0] hold_data_valid_q;
  logic [STREAMS-1:0][HOLD_COUNT_W-1:0] hold_stored_q;
  line_t [STREAMS-1:0] hold_data;
  line_t [STREAMS-1:0] fifo_in_data;

  // beat side
  logic [16:0] row_q;
  logic [16:0] beat_q;
  logic [BEAT_SLOT_W-1:0] src_slot_q;
  logic [BEAT_SLOT_W-1:0] vec_slot_q;
  logic [WORD_W-1:0] row_value_word_q;
  logic row_last_beat;
  logic last_row;
  logic take_beat;
  logic [BEAT_SLOT_W-1:0] src_slots;

  assign src_lines_per_row = bf16_q ?
      17'((20'({cols_q, 1'b0}) + 20'(LINE_BYTES - 1)) >> LINE_OFS_W) :
      17'((20'({cols_q, 2'b00}) + 20'(LINE_BYTES - 1)) >> LINE_OFS_W);
  assign vec_lines_per_row = 17'((18'(cols_q) + 18'(WORDS - 1)) >> WORD_W);
  assign row_value_lines = 17'((18'(rows_q) + 18'(row_value_word_start_q) + 18'(WORDS - 1)) >> WORD_W);
  assign beats_per_row = 17'((18'(cols_q) + 18'(LANES - 1)) >> $clog2(LANES));
  assign held_lines = (vec_lines_per_row < 17'(HOLD_LINES)) ? vec_lines_per_row : 17'(HOLD_LINES);
  assign src_slots = bf16_q ? BEAT_SLOT_W'(2 * WORDS / LANES - 1) : BEAT_SLOT_W'(WORDS / LANES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      rows_q <= '0;
      cols_q <= '0;
      bf16_q <= 1'b0;
      src_stride_q <= '0;
      used_q <= '0;
      scale_line_q <= '0;
      bias_line_q <= '0;
      row_value_line_q <= '0;
      row_value_word_start_q <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      rows_q <= start_rows;
      cols_q <= start_cols;
      bf16_q <= start_bf16;
      src_stride_q <= start_src_stride;
      used_q <= {1'b1, start_bias, start_scale, start_row_value};
      scale_line_q <= start_scale_line;
      bias_line_q <= start_bias_line;
      row_value_line_q <= start_row_value_line;
      row_value_word_start_q <= start_row_value_word;
    end else if (take_beat && beat_last) begin
      active_q <= 1'b0;
    end
  end

  // read generators, row values and vectors ahead of the source
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      room[stream] = (32'(outstanding_q[stream]) + 32'(hold_data_valid_q[stream]) +
                      32'(fifo_count[stream]) < DEPTH);
      from_hold[stream] = is_vector(stream) && (gen_row_q[stream] != '0) &&
          (gen_line_q[stream] < 17'(HOLD_LINES));
      want[stream] = active_q && used_q[stream] && !gen_done_q[stream] && room[stream] &&
          !from_hold[stream];
      hold_rd[stream] = active_q && used_q[stream] && !gen_done_q[stream] && room[stream] &&
          from_hold[stream] && (outstanding_q[stream] == '0);
    end
    want_line[STREAM_ROW_VALUE] = row_value_line_q + LINE_ADDR_W'(gen_line_q[STREAM_ROW_VALUE]);
    want_line[STREAM_SCALE] = scale_line_q + LINE_ADDR_W'(gen_line_q[STREAM_SCALE]);
    want_line[STREAM_BIAS] = bias_line_q + LINE_ADDR_W'(gen_line_q[STREAM_BIAS]);
    want_line[STREAM_SRC] = src_row_line_q + LINE_ADDR_W'(gen_line_q[STREAM_SRC]);
    pick = STREAM_SRC;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (want[stream]) begin
        pick = stream_e'(stream);
      end
    end
  end

  assign rd_valid = (want != '0) && id_in_ready;
  assign rd_line = want_line[pick];
  assign take = rd_valid && rd_ready;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      advance[stream] = (take && pick == stream_e'(stream)) || hold_rd[stream];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_done_q <= '0;
      gen_row_q <= '0;
      gen_line_q <= '0;
      src_row_line_q <= '0;
    end else if (flush) begin
      gen_done_q <= '0;
    end else if (start) begin
      gen_done_q <= '0;
      gen_row_q <= '0;
      gen_line_q <= '0;
      src_row_line_q <= start_src_line;
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        logic [16:0] lines;

        lines = (stream == 32'(STREAM_SRC)) ? src_lines_per_row : vec_lines_per_row;
        if (advance[stream] && stream == 32'(STREAM_ROW_VALUE)) begin
          gen_line_q[stream] <= gen_line_q[stream] + 17'd1;
          if (gen_line_q[stream] + 17'd1 == row_value_lines) begin
            gen_done_q[stream] <= 1'b1;
          end
        end else if (advance[stream] && gen_line_q[stream] + 17'd1 == lines) begin
          gen_line_q[stream] <= '0;
          gen_row_q[stream]  <= gen_row_q[stream] + 17'd1;
          if (stream == 32'(STREAM_SRC)) begin
            src_row_line_q <= src_row_line_q + src_stride_q;
          end
          if (gen_row_q[stream] + 17'd1 == rows_q) begin
            gen_done_q[stream] <= 1'b1;
          end
        end else if (advance[stream]) begin
          gen_line_q[stream] <= gen_line_q[stream] + 17'd1;
        end
      end
    end
  end

  // responses come back in read order
  jm_fifo #(
      .T    (stream_e),
      .DEPTH(DEPTH)
  ) u_id_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (take),
      .in_ready (id_in_ready),
      .in_data  (pick),
      .out_valid(id_valid),
      .out_ready(rsp_valid),
      .out_data (rsp_stream),
      .count    (id_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (flush) begin
      outstanding_q <= '0;
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if ((take && pick == stream_e'(stream)) &&
            !(rsp_valid && rsp_stream == stream_e'(stream))) begin
          outstanding_q[stream] <= outstanding_q[stream] + 1'b1;
        end else if (!(take && pick == stream_e'(stream)) && rsp_valid &&
            rsp_stream == stream_e'(stream)) begin
          outstanding_q[stream] <= outstanding_q[stream] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      rsp_here[stream] = rsp_valid && id_valid && rsp_stream == stream_e'(stream);
    end
  end

  // the first row fills the held lines, later rows read them while the scratchpad reads
  // of their stream have all returned, so the line queue stays in row order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_stored_q <= '0;
      hold_data_valid_q <= '0;
    end else if (flush || start) begin
      hold_stored_q <= '0;
      hold_data_valid_q <= '0;
    end else begin
      hold_data_valid_q <= hold_rd;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (hold_wr[stream]) begin
          hold_stored_q[stream] <= hold_stored_q[stream] + 1'b1;
        end
      end
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    if (is_vector(stream)) begin : g_hold
      assign hold_wr[stream] = rsp_here[stream] && (17'(hold_stored_q[stream]) < held_lines);

      jm_ram_1r1w #(
          .WIDTH(LINE_BYTES * 8),
          .DEPTH(HOLD_LINES)
      ) u_hold (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (hold_rd[stream]),
          .rd_addr(HOLD_W'(gen_line_q[stream])),
          .rd_data(hold_data[stream]),
          .wr_en  (hold_wr[stream]),
          .wr_addr(HOLD_W'(hold_stored_q[stream])),
          .wr_data(rsp_data),
          .wr_mask('1)
      );
    end else begin : g_direct
      assign hold_wr[stream]   = 1'b0;
      assign hold_data[stream] = '0;
    end

    assign fifo_in_data[stream] = hold_data_valid_q[stream] ? hold_data[stream] : rsp_data;

    jm_fifo #(
        .T    (line_t),
        .DEPTH(DEPTH)
    ) u_line_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (rsp_here[stream] || hold_data_valid_q[stream]),
        .in_ready (fifo_in_ready[stream]),
        .in_data  (fifo_in_data[stream]),
        .out_valid(head_valid[stream]),
        .out_ready(pop[stream]),
        .out_data (head[stream]),
        .count    (fifo_count[stream])
    );
  end

  // beats of L columns
  assign row_last_beat = (beat_q + 17'd1 == beats_per_row);
  assign last_row = (row_q + 17'd1 == rows_q);
  assign beat_valid = active_q && head_valid[STREAM_SRC] &&
      (!used_q[STREAM_SCALE] || head_valid[STREAM_SCALE]) &&
      (!used_q[STREAM_BIAS] || head_valid[STREAM_BIAS]) &&
      (!used_q[STREAM_ROW_VALUE] || head_valid[STREAM_ROW_VALUE]);
  assign take_beat = beat_valid && beat_ready;
  assign beat_row_first = (beat_q == '0);
  assign beat_row_last = row_last_beat;
  assign beat_last = row_last_beat && last_row;

  always_comb begin
    logic [2*WORDS-1:0][15:0] halves;

    halves = head[STREAM_SRC];
    for (int lane = 0; lane < LANES; lane++) begin
      if (bf16_q) begin
        beat_values[lane] = 32'(halves[32'(src_slot_q)*LANES+lane]);
      end else begin
        beat_values[lane] = head[STREAM_SRC][WORD_W'(32'(src_slot_q)*LANES+lane)];
      end
      beat_scale[lane] = head[STREAM_SCALE][WORD_W'(32'(vec_slot_q)*LANES+lane)];
      beat_bias[lane] = head[STREAM_BIAS][WORD_W'(32'(vec_slot_q)*LANES+lane)];
      beat_lane_valid[lane] = (32'(beat_q) * LANES + lane < 32'(cols_q));
    end
    beat_row_value = head[STREAM_ROW_VALUE][row_value_word_q];

    pop = '0;
    if (take_beat) begin
      pop[STREAM_SRC] = row_last_beat || (src_slot_q == src_slots);
      pop[STREAM_SCALE] = used_q[STREAM_SCALE] &&
          (row_last_beat || (vec_slot_q == BEAT_SLOT_W'(VEC_SLOTS - 1)));
      pop[STREAM_BIAS] = used_q[STREAM_BIAS] &&
          (row_last_beat || (vec_slot_q == BEAT_SLOT_W'(VEC_SLOTS - 1)));
      pop[STREAM_ROW_VALUE] = used_q[STREAM_ROW_VALUE] && row_last_beat &&
          (last_row || (row_value_word_q == WORD_W'(WORDS - 1)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      beat_q <= '0;
      src_slot_q <= '0;
      vec_slot_q <= '0;
      row_value_word_q <= '0;
    end else if (start) begin
      row_q <= '0;
      beat_q <= '0;
      src_slot_q <= '0;
      vec_slot_q <= '0;
      row_value_word_q <= start_row_value_word;
    end else if (take_beat) begin
      if (row_last_beat) begin
        row_q <= row_q + 17'd1;
        beat_q <= '0;
        src_slot_q <= '0;
        vec_slot_q <= '0;
        row_value_word_q <= row_value_word_q + 1'b1;
      end else begin
        beat_q <= beat_q + 17'd1;
        src_slot_q <= (src_slot_q == src_slots) ? '0 : src_slot_q + 1'b1;
        vec_slot_q <= (vec_slot_q == BEAT_SLOT_W'(VEC_SLOTS - 1)) ? '0 : vec_slot_q + 1'b1;
      end
    end
  end

  assign busy = active_q || (outstanding_q != '0) || (hold_data_valid_q != '0) || (head_valid != '0);

endmodule
