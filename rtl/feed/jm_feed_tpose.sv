module jm_feed_tpose
  import jm_pkg::*;
  import jm_feed_pkg::*;
#(
    parameter jm_build_e   BUILD      = JM_BUILD_LARGE,
    parameter int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic                          pass_valid,
    input  logic                          pass_fp4,
    input  logic [$clog2(LINE_BYTES)-1:0] pass_offset,
    input  logic [                  16:0] pass_lines,
    input  logic [                   9:0] pass_rows,
    output logic                          pass_done,

    input  logic                    line_valid,
    output logic                    line_pop,
    input  logic [8*LINE_BYTES-1:0] line_data,

    output logic                    row_valid,
    input  logic                    row_pop,
    output logic [8*LINE_BYTES-1:0] row_data
);

  localparam int unsigned NIBBLES = 2 * LINE_BYTES;
  localparam int unsigned DEPTH = 2 * LINE_BYTES;
  localparam int unsigned ROW_IDX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = ROW_IDX_W + 1;
  localparam int unsigned BUFFERS = 2;

  typedef logic [NIBBLES-1:0][3:0] row_t;
  typedef logic [COUNT_W-1:0] count_t;

  row_t                   store         [BUFFERS][DEPTH];
  logic   [  BUFFERS-1:0] full_q;
  count_t [  BUFFERS-1:0] count_q;
  logic                   fill_sel_q;
  logic                   read_sel_q;
  logic   [          7:0] stored_row_q;
  logic                   first_block_q;
  logic   [          9:0] left_q;
  logic   [ROW_IDX_W-1:0] read_idx_q;

  logic                   fire;
  logic                   block_end;
  logic   [          9:0] left;
  logic   [         10:0] room;
  logic   [          9:0] block_rows;
  logic   [  NIBBLES-1:0] nibble_en;
  row_t                   shifted;
  logic                   read_last;

  // a block ends at the end of its line or of the pass
  assign left = first_block_q ? pass_rows : left_q;
  assign room = (pass_fp4 ? 11'(DEPTH) : 11'(LINE_BYTES))
      - (first_block_q ? (11'(pass_offset) << pass_fp4) : 11'd0);
  assign block_rows = (11'(left) > room) ? 10'(room) : left;

  assign fire = pass_valid && line_valid && !full_q[fill_sel_q] && !flush;
  assign line_pop = fire;
  assign block_end = fire && (17'(stored_row_q) == pass_lines - 1'b1);
  assign pass_done = block_end && (left == block_rows);

  // element i of the block is element i of the line after the pass offset
  assign shifted = first_block_q ? row_t'(line_data >> {pass_offset, 3'd0}) : row_t'(line_data);

  // stored row k goes to byte k of every row, or to nibble k at E2M1
  always_comb begin
    for (int p = 0; p < NIBBLES; p++) begin
      nibble_en[p] = pass_fp4 ? (8'(p) == stored_row_q) : (8'(p / 2) == stored_row_q);
    end
  end

  // one generate branch per row keeps every procedural loop short for elaboration
  for (genvar i = 0; i < DEPTH; i++) begin : g_row
    row_t write_row;

    always_comb begin
      for (int p = 0; p < NIBBLES; p++) begin
        if (pass_fp4) begin
          write_row[p] = shifted[i];
        end else if (i < LINE_BYTES) begin
          write_row[p] = shifted[(2*i+(p%2))%NIBBLES];
        end else begin
          write_row[p] = 4'h0;
        end
      end
    end

    for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
      row_t row_q;

      always_ff @(posedge clk) begin
        if (fire && (fill_sel_q == 1'(b))) begin
          for (int p = 0; p < NIBBLES; p++) begin
            if (nibble_en[p]) begin
              row_q[p] <= write_row[p];
            end
          end
        end
      end

      assign store[b][i] = row_q;
    end
  end

  // gather side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_sel_q <= 1'b0;
      stored_row_q <= '0;
      first_block_q <= 1'b1;
      left_q <= '0;
    end else if (flush) begin
      fill_sel_q <= 1'b0;
      stored_row_q <= '0;
      first_block_q <= 1'b1;
      left_q <= '0;
    end else if (block_end) begin
      fill_sel_q <= !fill_sel_q;
      stored_row_q <= '0;
      first_block_q <= pass_done;
      left_q <= left - block_rows;
    end else if (fire) begin
      stored_row_q <= stored_row_q + 1'b1;
    end
  end

  // launch side, one row per pop in block order
  assign row_valid = full_q[read_sel_q];
  assign row_data  = store[read_sel_q][read_idx_q];
  assign read_last = (count_t'(read_idx_q) == count_q[read_sel_q] - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_sel_q <= 1'b0;
      read_idx_q <= '0;
    end else if (flush) begin
      read_sel_q <= 1'b0;
      read_idx_q <= '0;
    end else if (row_pop && row_valid) begin
      read_sel_q <= read_last ? !read_sel_q : read_sel_q;
      read_idx_q <= read_last ? '0 : read_idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q  <= '0;
      count_q <= '0;
    end else if (flush) begin
      full_q  <= '0;
      count_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (block_end && (fill_sel_q == b[0])) begin
          full_q[b]  <= 1'b1;
          count_q[b] <= count_t'(block_rows);
        end else if (row_pop && row_valid && read_last && (read_sel_q == b[0])) begin
          full_q[b] <= 1'b0;
        end
      end
    end
  end

endmodule
