module jm_feed_reader
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE,
    parameter int unsigned BYTES = jm_array_dim(BUILD),
    parameter int unsigned DEPTH = 8,
    parameter int unsigned DIM_W = 17,
    parameter int unsigned STRIDE_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic                   pass_valid,
    input  logic [SPAD_ADDR_W-1:0] pass_addr,
    // stride bits above the scratchpad size wrap out
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   STRIDE_W-1:0] pass_stride,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      DIM_W-1:0] pass_lines,
    output logic                   pass_done,

    output logic                      spad_req_valid,
    input  logic                      spad_req_ready,
    output jm_cfg#(BUILD)::spad_req_t spad_req,
    input  logic                      spad_rsp_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_rsp,

    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [BYTES-1:0][7:0] out_data,

    output logic idle
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_OFS_W = cfg::LINE_OFS_W;
  localparam int unsigned LINE_ADDR_W = cfg::LINE_ADDR_W;
  localparam int unsigned CHUNKS = LINE_BYTES / BYTES;
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned CHUNK_LSB = $clog2(BYTES);
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);
  localparam int unsigned LAT = SPAD_RD_LAT;

  typedef logic [BYTES-1:0][7:0] chunk_t;

  // read in flight, aligned with the scratchpad latency
  typedef struct packed {
    logic               valid;
    logic               drop;
    logic [CHUNK_W-1:0] chunk;
  } flight_t;

  logic                          req_valid_q;
  logic    [    LINE_ADDR_W-1:0] req_line_q;
  logic    [        CHUNK_W-1:0] req_chunk_q;
  logic    [          DIM_W-1:0] line_count_q;
  logic    [    SPAD_ADDR_W-1:0] offset_q;
  logic    [       CREDIT_W-1:0] credit_q;
  flight_t                       flight_q      [LAT];

  logic                          req_fire;
  logic                          gen;
  logic                          gen_last;
  // only the line address and the chunk select are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [    SPAD_ADDR_W-1:0] gen_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [        CHUNK_W-1:0] gen_chunk;
  logic                          land;
  chunk_t                        land_data;
  logic                          pop;
  logic                          fifo_in_ready;
  logic    [$clog2(DEPTH+1)-1:0] fifo_count;
  logic                          flight_any;

  // request generation, one line per cycle while credit lasts
  assign req_fire = req_valid_q && spad_req_ready;
  assign gen = pass_valid && !flush && (credit_q != '0) && (!req_valid_q || spad_req_ready);
  assign gen_last = (line_count_q == pass_lines);
  assign gen_addr = pass_addr + offset_q;
  assign pass_done = gen && gen_last;

  if (CHUNKS > 1) begin : g_chunk
    assign gen_chunk = gen_addr[CHUNK_LSB+:CHUNK_W];
  end else begin : g_line
    assign gen_chunk = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_count_q <= DIM_W'(1);
      offset_q <= '0;
    end else if (flush || pass_done) begin
      line_count_q <= DIM_W'(1);
      offset_q <= '0;
    end else if (gen) begin
      line_count_q <= line_count_q + 1'b1;
      offset_q <= offset_q + SPAD_ADDR_W'(pass_stride);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_line_q  <= '0;
      req_chunk_q <= '0;
    end else if (flush) begin
      // a pending request stays up until accepted, its data is dropped on return
      if (req_fire) begin
        req_valid_q <= 1'b0;
      end
    end else if (gen) begin
      req_valid_q <= 1'b1;
      req_line_q  <= gen_addr[LINE_OFS_W+:LINE_ADDR_W];
      req_chunk_q <= gen_chunk;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_comb begin
    spad_req = '0;
    spad_req.write = 1'b0;
    spad_req.line = req_line_q;
  end
  assign spad_req_valid = req_valid_q;

  // credit covers the request register, reads in flight and the landing buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(DEPTH);
    end else if (flush) begin
      credit_q <= CREDIT_W'(DEPTH);
    end else if (gen != pop) begin
      credit_q <= gen ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  // reads in flight, marked dropped on flush so that their data is discarded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT; i++) begin
        flight_q[i] <= '0;
      end
    end else begin
      flight_q[0].valid <= req_fire;
      flight_q[0].drop  <= flush;
      flight_q[0].chunk <= req_chunk_q;
      for (int i = 1; i < LAT; i++) begin
        flight_q[i].valid <= flight_q[i-1].valid;
        flight_q[i].drop  <= flight_q[i-1].drop || flush;
        flight_q[i].chunk <= flight_q[i-1].chunk;
      end
    end
  end

  always_comb begin
    flight_any = 1'b0;
    for (int i = 0; i < LAT; i++) begin
      flight_any = flight_any || flight_q[i].valid;
    end
  end

  // landing buffer
  assign land = spad_rsp_valid && flight_q[LAT-1].valid && !flight_q[LAT-1].drop && !flush;
  assign land_data = spad_rsp.data[flight_q[LAT-1].chunk*BYTES*8+:BYTES*8];
  assign pop = out_valid && out_ready;

  jm_fifo #(
      .T    (chunk_t),
      .DEPTH(DEPTH)
  ) u_land_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (land),
      .in_ready (fifo_in_ready),
      .in_data  (land_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (fifo_count)
  );

  assign idle = !req_valid_q && !flight_any && !out_valid;

  // the landing buffer cannot overflow because every read holds a credit
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = ^{fifo_in_ready, fifo_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
