module jm_vpu_intake
  import jm_pkg::*;
  import jm_vpu_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic      seq_vpu_drain_valid,
    output logic      seq_vpu_drain_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the accumulator uses the half
    input  jm_drain_t seq_vpu_drain,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                            drain_valid,
    input  logic                            drain_ready,
    output jm_vpu_cfg#(BUILD)::drain_ctrl_t drain,

    output logic                         vec_valid,
    input  logic                         vec_ready,
    output jm_vpu_cfg#(BUILD)::vec_req_t vec
);

  typedef jm_vpu_cfg#(BUILD) vcfg;
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned LINE_BYTES = jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD)) - LINE_OFS_W;
  localparam int unsigned VEC_LINE_W = vcfg::VEC_LINE_W;

  typedef vcfg::drain_ctrl_t drain_ctrl_t;
  typedef vcfg::vec_req_t vec_req_t;

  localparam int unsigned DRAIN_DEPTH = 2;

  drain_ctrl_t drain_in;
  vec_req_t vec_in;
  logic drain_in_ready;
  logic vec_in_ready;
  logic [SPAD_ADDR_W-1:0] bias_base;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DRAIN_DEPTH+1)-1:0] drain_count;
  logic [$clog2(DRAIN_DEPTH+1)-1:0] vec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign drain_in.out_fmt = seq_vpu_drain.out.out_fmt;
  assign drain_in.ovf_nan = seq_vpu_drain.out.ovf_nan;
  assign drain_in.sfu_fn = seq_vpu_drain.sfu_fn;
  assign drain_in.chan_scale = seq_vpu_drain.out.chan_scale;
  assign drain_in.bias = seq_vpu_drain.out.bias;
  assign drain_in.rows = seq_vpu_drain.rows;
  assign drain_in.cols = (seq_vpu_drain.n_valid > 17'(COLS)) ? 17'(COLS) : seq_vpu_drain.n_valid;
  assign drain_in.c_addr = seq_vpu_drain.c_addr;
  assign drain_in.c_stride = seq_vpu_drain.c_stride[SPAD_ADDR_W-1:0];

  // the bias vector starts at the line after the scale vector
  assign bias_base = seq_vpu_drain.out.chan_scale ? jm_vpu_line_up(
      seq_vpu_drain.vec_addr + SPAD_ADDR_W'({seq_vpu_drain.n, 2'b00}), LINE_BYTES
  ) : seq_vpu_drain.vec_addr;
  assign vec_in.cmd_first = seq_vpu_drain.cmd_first;
  assign vec_in.scale = seq_vpu_drain.out.chan_scale;
  assign vec_in.bias = seq_vpu_drain.out.bias;

  // only the lines of the tile's own columns, because the matmul registers its vectors up to N
  assign vec_in.lines = VEC_LINE_W'((drain_in.cols + 17'(LINE_BYTES / 4 - 1)) >> (LINE_OFS_W - 2));
  assign vec_in.scale_line = LINE_ADDR_W'((seq_vpu_drain.vec_addr +
      SPAD_ADDR_W'({seq_vpu_drain.n0, 2'b00})) >> LINE_OFS_W);
  assign vec_in.bias_line = LINE_ADDR_W'((bias_base +
      SPAD_ADDR_W'({seq_vpu_drain.n0, 2'b00})) >> LINE_OFS_W);

  jm_fifo #(
      .T    (drain_ctrl_t),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (seq_vpu_drain_valid && vec_in_ready),
      .in_ready (drain_in_ready),
      .in_data  (drain_in),
      .out_valid(drain_valid),
      .out_ready(drain_ready),
      .out_data (drain),
      .count    (drain_count)
  );

  jm_fifo #(
      .T    (vec_req_t),
      .DEPTH(DRAIN_DEPTH)
  ) u_vec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (seq_vpu_drain_valid && drain_in_ready),
      .in_ready (vec_in_ready),
      .in_data  (vec_in),
      .out_valid(vec_valid),
      .out_ready(vec_ready),
      .out_data (vec),
      .count    (vec_count)
  );

  // drops new drains while aborting
  assign seq_vpu_drain_ready = (drain_in_ready && vec_in_ready) || abort;

endmodule
