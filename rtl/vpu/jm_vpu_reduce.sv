module jm_vpu_reduce #(
    parameter int unsigned LANES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                   in_valid,
    input logic                   in_max,
    input logic                   in_row_last,
    input logic [LANES-1:0]       in_lane_valid,
    input logic [LANES-1:0][31:0] in_values,

    output logic        out_valid,
    output logic [31:0] out_value
);

  localparam int unsigned COMBINE_LAT = 5;
  localparam int unsigned CHUNK = 16;
  localparam int unsigned PARTIALS = 4;
  localparam int unsigned LANE_LEVELS = $clog2(LANES);
  localparam int unsigned CHUNK_BEATS = CHUNK / LANES;
  localparam int unsigned BEAT_W = (CHUNK_BEATS > 1) ? $clog2(CHUNK_BEATS) : 1;
  localparam logic [31:0] SUM_FILL = 32'h8000_0000;
  localparam logic [31:0] MAX_FILL = 32'hFF80_0000;

  typedef struct packed {
    logic valid;
    logic max;
    logic row_last;
    logic last;
  } tag_t;

  typedef struct packed {
    logic valid;
    logic max;
    logic row_last;
    logic [1:0] partial;
    logic [2:0] used;
  } partial_tag_t;

  tag_t tree_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // one beat is a whole chunk on the large build
  tag_t tree_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][31:0] level_values[LANE_LEVELS+1];
  logic [BEAT_W-1:0] beat_q;

  logic chunk_valid;
  logic chunk_max;
  logic chunk_row_last;
  logic [31:0] chunk_value;

  function automatic logic [31:0] fill(logic max);
    return max ? MAX_FILL : SUM_FILL;
  endfunction

  // lane tree, columns 2i and 2i + 1 first
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      level_values[0][lane] = in_lane_valid[lane] ? in_values[lane] : fill(in_max);
    end
  end

  for (genvar level = 0; level < LANE_LEVELS; level++) begin : g_level
    for (genvar node = 0; node < (LANES >> (level + 1)); node++) begin : g_node
      /* verilator lint_off UNUSEDSIGNAL */
      logic node_valid;
      /* verilator lint_on UNUSEDSIGNAL */
      logic level_valid;
      logic level_max;

      if (level == 0) begin : g_first
        assign level_valid = in_valid;
        assign level_max   = in_max;
      end else begin : g_later
        jm_vpu_pipe #(
            .T    (logic [1:0]),
            .DEPTH(level * COMBINE_LAT)
        ) u_level_tag (
            .clk     (clk),
            .rst_n   (rst_n),
            .flush   (flush),
            .in_data ({in_valid, in_max}),
            .out_data({level_valid, level_max})
        );
      end

      jm_vpu_combine u_combine (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (level_valid),
          .in_max   (level_max),
          .in_a     (level_values[level][2*node]),
          .in_b     (level_values[level][2*node+1]),
          .out_valid(node_valid),
          .out_value(level_values[level+1][node])
      );
    end
    for (genvar node = (LANES >> (level + 1)); node < LANES; node++) begin : g_unused
      assign level_values[level+1][node] = '0;
    end
  end

  // chunk position of each beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (flush) begin
      beat_q <= '0;
    end else if (in_valid) begin
      beat_q <= (in_row_last || beat_q == BEAT_W'(CHUNK_BEATS - 1)) ? '0 : beat_q + 1'b1;
    end
  end

  assign tree_in.valid = in_valid;
  assign tree_in.max = in_max;
  assign tree_in.row_last = in_row_last;
  assign tree_in.last = in_row_last || (beat_q == BEAT_W'(CHUNK_BEATS - 1));

  jm_vpu_pipe #(
      .T    (tag_t),
      .DEPTH(LANE_LEVELS * COMBINE_LAT)
  ) u_tree_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_data (tree_in),
      .out_data(tree_out)
  );

  // beats of one chunk, paired in arrival order
  if (CHUNK_BEATS > 1) begin : g_chunk
    localparam int unsigned PAIR_LEVELS = $clog2(CHUNK_BEATS);

    logic [PAIR_LEVELS:0] pair_valid;
    logic [PAIR_LEVELS:0] pair_max;
    /* verilator lint_off UNUSEDSIGNAL */
    // a chunk always ends at the last level
    logic [PAIR_LEVELS:0] pair_last;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PAIR_LEVELS:0] pair_row_last;
    logic [PAIR_LEVELS:0][31:0] pair_value;

    assign pair_valid[0] = tree_out.valid;
    assign pair_max[0] = tree_out.max;
    assign pair_last[0] = tree_out.last;
    assign pair_row_last[0] = tree_out.row_last;
    assign pair_value[0] = level_values[LANE_LEVELS][0];

    for (genvar level = 0; level < PAIR_LEVELS; level++) begin : g_pair
      jm_vpu_pair u_pair (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .in_valid    (pair_valid[level]),
          .in_max      (pair_max[level]),
          .in_last     (pair_last[level]),
          .in_row_last (pair_row_last[level]),
          .in_value    (pair_value[level]),
          .out_valid   (pair_valid[level+1]),
          .out_max     (pair_max[level+1]),
          .out_last    (pair_last[level+1]),
          .out_row_last(pair_row_last[level+1]),
          .out_value   (pair_value[level+1])
      );
    end

    assign chunk_valid = pair_valid[PAIR_LEVELS];
    assign chunk_max = pair_max[PAIR_LEVELS];
    assign chunk_row_last = pair_row_last[PAIR_LEVELS];
    assign chunk_value = pair_value[PAIR_LEVELS];
  end else begin : g_no_chunk
    assign chunk_valid = tree_out.valid;
    assign chunk_max = tree_out.max;
    assign chunk_row_last = tree_out.row_last;
    assign chunk_value = level_values[LANE_LEVELS][0];
  end

  // chunk j into partial j mod 4, the first four start from the fill
  logic [PARTIALS-1:0][31:0] partial_q;
  logic [1:0] next_partial_q;
  logic [2:0] seen_q;
  logic [31:0] partial_a;
  logic [31:0] partial_result;
  partial_tag_t partial_in;
  partial_tag_t partial_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic partial_combine_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (seen_q < 3'(PARTIALS)) begin
      partial_a = fill(chunk_max);
    end else if (partial_out.valid && partial_out.partial == next_partial_q) begin
      partial_a = partial_result;
    end else begin
      partial_a = partial_q[next_partial_q];
    end
    partial_in.valid = chunk_valid;
    partial_in.max = chunk_max;
    partial_in.row_last = chunk_row_last;
    partial_in.partial = next_partial_q;
    partial_in.used = (seen_q < 3'(PARTIALS)) ? seen_q + 3'd1 : 3'(PARTIALS);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_partial_q <= '0;
      seen_q <= '0;
    end else if (flush) begin
      next_partial_q <= '0;
      seen_q <= '0;
    end else if (chunk_valid) begin
      next_partial_q <= chunk_row_last ? '0 : next_partial_q + 2'd1;
      seen_q <= chunk_row_last ? '0 : ((seen_q < 3'(PARTIALS)) ? seen_q + 3'd1 : seen_q);
    end
  end

  jm_vpu_combine u_partial (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chunk_valid),
      .in_max   (chunk_max),
      .in_a     (partial_a),
      .in_b     (chunk_value),
      .out_valid(partial_combine_valid),
      .out_value(partial_result)
  );

  jm_vpu_pipe #(
      .T    (partial_tag_t),
      .DEPTH(COMBINE_LAT)
  ) u_partial_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_data (partial_in),
      .out_data(partial_out)
  );

  always_ff @(posedge clk) begin
    if (partial_out.valid) begin
      partial_q[partial_out.partial] <= partial_result;
    end
  end

  // row result (p0 op p1) op (p2 op p3)
  logic snap_valid_q;
  logic snap_max_q;
  logic [PARTIALS-1:0][31:0] snap_q;
  logic [1:0][31:0] half_value;
  logic [1:0] half_tag;
  logic final_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] half_combine_valid;
  logic final_combine_valid;
  logic half_tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
      snap_max_q   <= 1'b0;
    end else if (flush) begin
      snap_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= partial_out.valid && partial_out.row_last;
      snap_max_q   <= partial_out.max;
    end
  end

  always_ff @(posedge clk) begin
    if (partial_out.valid && partial_out.row_last) begin
      for (int i = 0; i < PARTIALS; i++) begin
        if (i == int'(partial_out.partial)) begin
          snap_q[i] <= partial_result;
        end else if (i < int'(partial_out.used)) begin
          snap_q[i] <= partial_q[i];
        end else begin
          snap_q[i] <= fill(partial_out.max);
        end
      end
    end
  end

  for (genvar pair = 0; pair < 2; pair++) begin : g_half
    jm_vpu_combine u_half (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (snap_valid_q),
        .in_max   (snap_max_q),
        .in_a     (snap_q[2*pair]),
        .in_b     (snap_q[2*pair+1]),
        .out_valid(half_combine_valid[pair]),
        .out_value(half_value[pair])
    );
  end

  jm_vpu_pipe #(
      .T    (logic [1:0]),
      .DEPTH(COMBINE_LAT)
  ) u_half_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_data ({snap_valid_q, snap_max_q}),
      .out_data(half_tag)
  );

  assign half_tag_valid = half_tag[1];

  jm_vpu_combine u_final (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (half_tag[1]),
      .in_max   (half_tag[0]),
      .in_a     (half_value[0]),
      .in_b     (half_value[1]),
      .out_valid(final_combine_valid),
      .out_value(out_value)
  );

  jm_vpu_pipe #(
      .T    (logic),
      .DEPTH(COMBINE_LAT)
  ) u_final_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_data (half_tag[1]),
      .out_data(final_valid)
  );

  assign out_valid = final_valid;

endmodule
