module jm_feed_wtcol
  import jm_pkg::*;
  import jm_feed_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic                                         pass_valid,
    input  logic [$clog2(jm_spad_line_bytes(BUILD))-1:0] pass_offset,
    input  logic [                                 16:0] pass_lines,
    output logic                                         pass_done,

    input  logic                                   line_valid,
    output logic                                   line_pop,
    input  logic [8*jm_spad_line_bytes(BUILD)-1:0] line_data,

    output logic                                        tile_valid,
    input  logic                                        tile_free,
    input  logic                                        tile_split,
    input  logic [$clog2(jm_array_dim(BUILD))-1:0]      tile_row,
    output logic [        jm_array_dim(BUILD)-1:0][7:0] tile_data
);

  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned ROWS = jm_array_dim(BUILD);
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned HALF_COLS = COLS / 2;
  localparam int unsigned COL_IDX_W = $clog2(COLS);
  localparam int unsigned BUFFERS = 2;

  typedef logic [LINE_BYTES-1:0][7:0] column_t;

  column_t                 column_q     [BUFFERS][COLS];
  logic    [  BUFFERS-1:0] full_q;
  logic                    fill_sel_q;
  logic                    read_sel_q;
  logic    [COL_IDX_W-1:0] column_idx_q;

  logic                    fire;

  // one stored row of B per column, from the pass offset on
  assign fire = pass_valid && line_valid && !full_q[fill_sel_q] && !flush;
  assign line_pop = fire;
  assign pass_done = fire && (17'(column_idx_q) == pass_lines - 1'b1);

  always_ff @(posedge clk) begin
    if (fire) begin
      column_q[fill_sel_q][column_idx_q] <= column_t'(line_data >> {pass_offset, 3'd0});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_sel_q   <= 1'b0;
      read_sel_q   <= 1'b0;
      column_idx_q <= '0;
      full_q       <= '0;
    end else if (flush) begin
      fill_sel_q   <= 1'b0;
      read_sel_q   <= 1'b0;
      column_idx_q <= '0;
      full_q       <= '0;
    end else begin
      if (pass_done) begin
        fill_sel_q   <= !fill_sel_q;
        column_idx_q <= '0;
      end else if (fire) begin
        column_idx_q <= column_idx_q + 1'b1;
      end
      if (tile_free && tile_valid) begin
        read_sel_q <= !read_sel_q;
      end
      for (int b = 0; b < BUFFERS; b++) begin
        if (pass_done && (fill_sel_q == b[0])) begin
          full_q[b] <= 1'b1;
        end else if (tile_free && tile_valid && (read_sel_q == b[0])) begin
          full_q[b] <= 1'b0;
        end
      end
    end
  end

  // array row r takes byte r of every column, and in split mode the right
  // half takes byte R + r of the left half's columns
  assign tile_valid = full_q[read_sel_q];

  always_comb begin
    for (int n = 0; n < COLS; n++) begin
      if (tile_split && (n >= HALF_COLS)) begin
        tile_data[n] = column_q[read_sel_q][n-HALF_COLS][(ROWS+int'(tile_row))%LINE_BYTES];
      end else begin
        tile_data[n] = column_q[read_sel_q][n][tile_row];
      end
    end
  end

endmodule
