module jm_seq
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  logic        cmd_seq_mm_valid,
    output logic        cmd_seq_mm_ready,
    input  jm_mm_desc_t cmd_seq_mm,
    output logic        seq_cmd_done_valid,
    output jm_done_t    seq_cmd_done,
    input  logic        cmd_eng_abort,
    output logic        seq_cmd_idle,

    output logic         seq_dma_desc_valid,
    input  logic         seq_dma_desc_ready,
    output jm_dma_desc_t seq_dma_desc,
    input  logic         dma_seq_done_valid,
    input  jm_done_t     dma_seq_done,

    output logic     seq_feed_pass_valid,
    input  logic     seq_feed_pass_ready,
    output jm_pass_t seq_feed_pass,
    input  logic     feed_seq_idle,

    output logic                       seq_acc_take_valid,
    output logic                       seq_acc_take_half,
    input  logic      [ACC_HALVES-1:0] acc_seq_owned,
    output logic                       seq_acc_drain_valid,
    input  logic                       seq_acc_drain_ready,
    output jm_drain_t                  seq_acc_drain,
    input  logic                       acc_seq_idle,

    output logic      seq_vpu_drain_valid,
    input  logic      seq_vpu_drain_ready,
    output jm_drain_t seq_vpu_drain,
    input  logic      vpu_seq_done_valid,
    input  logic      vpu_seq_idle
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned ROWS = cfg::ROWS;
  localparam int unsigned COLS = cfg::COLS;
  localparam int unsigned DIM_W = 17;
  localparam int unsigned ROWS_LOG2 = $clog2(ROWS);
  localparam int unsigned COLS_LOG2 = $clog2(COLS);
  localparam int unsigned BLOCK_LOG2 = $clog2(BLOCK_K);
  localparam bit SMALL = (BUILD == JM_BUILD_SMALL);
  localparam int unsigned HALF_LOG2 = $clog2(ACC_HALF_ROWS);
  localparam int unsigned DRAIN_DEPTH = 2;
  localparam int unsigned TRACK_DEPTH = 4;

  localparam logic [DIM_W-1:0] HALF_DIM = DIM_W'(ACC_HALF_ROWS);

  typedef logic [SPAD_ADDR_W-1:0] addr_t;
  typedef logic [DIM_W-1:0] dim_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_TAKE,
    WALK_PASS
  } walk_state_e;

  // one drained tile awaiting its post-processor done
  typedef struct packed {
    jm_job_t job;
    logic    cmd_last;
  } track_t;

  // pass and tile sizes of one command, in elements, bytes and blocks
  typedef struct packed {
    logic [3:0] k_log2;
    logic [3:0] n_log2;
    addr_t      a_step;
    addr_t      b_col_step;
    logic [2:0] block_step;
    logic [1:0] c_log2;
  } shape_t;

  function automatic shape_t command_shape(jm_in_fmt_e a_fmt, jm_in_fmt_e b_fmt,
                                           jm_out_fmt_e out_fmt);
    shape_t shape;
    logic   fp4;
    logic   fp8;
    fp4 = (a_fmt == FMT_E2M1);
    fp8 = (a_fmt == FMT_E4M3 || a_fmt == FMT_E5M2) && (b_fmt == FMT_E4M3 || b_fmt == FMT_E5M2);
    shape.k_log2 = 4'(ROWS_LOG2);
    shape.n_log2 = 4'(COLS_LOG2);
    shape.a_step = addr_t'(ROWS);
    shape.b_col_step = addr_t'(COLS);
    if (fp4) begin
      shape.k_log2 = 4'(ROWS_LOG2 + 1);
      shape.b_col_step = addr_t'(COLS / 2);
    end else if (fp8 && SMALL) begin
      shape.k_log2 = 4'(ROWS_LOG2 + 1);
      shape.n_log2 = 4'(COLS_LOG2 - 1);
      shape.a_step = addr_t'(2 * ROWS);
      shape.b_col_step = addr_t'(COLS / 2);
    end
    shape.block_step = 3'((1 << shape.k_log2) >> BLOCK_LOG2);
    unique case (out_fmt)
      OUT_INT32, OUT_FP32: shape.c_log2 = 2'd2;
      OUT_BF16: shape.c_log2 = 2'd1;
      default: shape.c_log2 = 2'd0;
    endcase
    return shape;
  endfunction

  walk_state_e                             walk_state_q;
  jm_mm_desc_t                             cmd_q;
  shape_t                                  shape_q;
  logic        [                     16:0] scale_stride_q;
  addr_t                                   a_scale_tile_q;
  addr_t                                   a_scale_pass_q;
  addr_t                                   b_scale_col_q;
  addr_t                                   b_scale_pass_q;
  logic                                    half_q;
  logic                                    tile_half_q;
  logic                                    pass_first_q;
  dim_t                                    m_left_q;
  dim_t                                    n_left_q;
  dim_t                                    k_left_q;
  addr_t                                   a_tile_q;
  addr_t                                   a_pass_q;
  addr_t                                   b_col_q;
  addr_t                                   b_pass_q;
  addr_t                                   c_col_q;
  addr_t                                   c_tile_q;

  logic                                    cmd_accept;
  logic                                    take_fire;
  logic                                    pass_fire;
  logic                                    pass_last;
  logic                                    tile_m_last;
  logic                                    tile_n_last;
  logic                                    track_room;
  dim_t                                    rows_cur;
  dim_t                                    k_valid_cur;
  dim_t                                    n_valid_cur;
  addr_t                                   a_stride_m_tile;
  addr_t                                   b_stride_pass;
  addr_t                                   c_stride_m_tile;
  addr_t                                   c_col_step;
  dim_t                                    k_pass;
  dim_t                                    n_tile;
  addr_t                                   a_scale_m_tile;
  addr_t                                   b_scale_n_tile;
  shape_t                                  shape_in;
  jm_drain_t                               drain_cur;

  logic        [$clog2(DRAIN_DEPTH+1)-1:0] drain_count;
  logic        [$clog2(TRACK_DEPTH+1)-1:0] track_count;
  logic                                    drain_push_ready;
  logic                                    drain_valid;
  logic                                    drain_pop;
  jm_drain_t                               drain_head;
  logic                                    drain_acc_sent_q;
  logic                                    drain_vpu_sent_q;
  logic                                    drain_acc_fire;
  logic                                    drain_vpu_fire;

  logic                                    track_push_ready;
  logic                                    track_valid;
  track_t                                  track_cur;
  track_t                                  track_head;
  logic                                    done_valid_q;
  jm_job_t                                 done_job_q;

  // current pass geometry
  assign shape_in = command_shape(cmd_seq_mm.a_fmt, cmd_seq_mm.b_fmt, cmd_seq_mm.out.out_fmt);
  assign k_pass = dim_t'(1) << shape_q.k_log2;
  assign n_tile = dim_t'(1) << shape_q.n_log2;
  assign rows_cur = (m_left_q > HALF_DIM) ? HALF_DIM : m_left_q;
  assign k_valid_cur = (k_left_q > k_pass) ? k_pass : k_left_q;
  assign n_valid_cur = (n_left_q > n_tile) ? n_tile : n_left_q;
  assign pass_last = (k_left_q <= k_pass);
  assign tile_m_last = (m_left_q <= HALF_DIM);
  assign tile_n_last = (n_left_q <= n_tile);

  assign a_stride_m_tile = addr_t'({cmd_q.a_stride, HALF_LOG2'(0)});
  assign c_stride_m_tile = addr_t'({cmd_q.c_stride, HALF_LOG2'(0)});
  assign b_stride_pass = addr_t'(cmd_q.b_stride) << shape_q.k_log2;
  assign c_col_step = addr_t'(n_tile) << shape_q.c_log2;
  assign a_scale_m_tile = addr_t'({scale_stride_q, HALF_LOG2'(0)});
  assign b_scale_n_tile = addr_t'(scale_stride_q) << shape_q.n_log2;

  // handshakes
  assign track_room = drain_push_ready && track_push_ready;
  assign cmd_accept = cmd_seq_mm_valid && cmd_seq_mm_ready;
  assign take_fire = (walk_state_q == WALK_TAKE) && !acc_seq_owned[half_q] && !cmd_eng_abort;
  assign pass_fire = seq_feed_pass_valid && seq_feed_pass_ready;

  assign cmd_seq_mm_ready = (walk_state_q == WALK_IDLE) && !cmd_eng_abort;
  assign seq_acc_take_valid = take_fire;
  assign seq_acc_take_half = half_q;

  assign seq_feed_pass_valid = (walk_state_q == WALK_PASS) && !cmd_eng_abort
      && (!pass_last || track_room);

  always_comb begin
    seq_feed_pass = '0;
    seq_feed_pass.a_fmt = cmd_q.a_fmt;
    seq_feed_pass.b_fmt = cmd_q.b_fmt;
    seq_feed_pass.a_trans = cmd_q.a_trans;
    seq_feed_pass.b_trans = cmd_q.b_trans;
    seq_feed_pass.a_scaled = cmd_q.a_scaled;
    seq_feed_pass.b_scaled = cmd_q.b_scaled;
    seq_feed_pass.a_addr = a_pass_q;
    seq_feed_pass.a_stride = cmd_q.a_stride;
    seq_feed_pass.b_addr = b_pass_q;
    seq_feed_pass.b_stride = cmd_q.b_stride;
    seq_feed_pass.a_scale_addr = a_scale_pass_q;
    seq_feed_pass.b_scale_addr = b_scale_pass_q;
    seq_feed_pass.scale_stride = scale_stride_q;
    seq_feed_pass.rows = rows_cur[9:0];
    seq_feed_pass.k_valid = k_valid_cur;
    seq_feed_pass.n_valid = n_valid_cur;
    seq_feed_pass.half = tile_half_q;
    seq_feed_pass.first = pass_first_q;
    seq_feed_pass.last = pass_last;
  end

  always_comb begin
    drain_cur = '0;
    drain_cur.half = tile_half_q;
    drain_cur.rows = rows_cur[9:0];
    drain_cur.n_valid = n_valid_cur;
    drain_cur.out = cmd_q.out;
    drain_cur.c_addr = c_tile_q;
    drain_cur.c_stride = cmd_q.c_stride;
    drain_cur.sfu_fn = cmd_q.sfu_fn;
    drain_cur.vec_addr = cmd_q.vec_addr;
    drain_cur.n = cmd_q.n;
    drain_cur.n0 = cmd_q.n - n_left_q;
  end

  // command register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
      shape_q <= '0;
      scale_stride_q <= '0;
    end else if (cmd_accept) begin
      cmd_q <= cmd_seq_mm;
      shape_q <= shape_in;
      scale_stride_q <= (cmd_seq_mm.k + 17'(BLOCK_K - 1)) >> BLOCK_LOG2;
    end
  end

  // loop nest, n outer, m inside, k innermost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
      pass_first_q <= 1'b0;
      m_left_q <= '0;
      n_left_q <= '0;
      k_left_q <= '0;
      a_tile_q <= '0;
      a_pass_q <= '0;
      b_col_q <= '0;
      b_pass_q <= '0;
      c_col_q <= '0;
      c_tile_q <= '0;
      a_scale_tile_q <= '0;
      a_scale_pass_q <= '0;
      b_scale_col_q <= '0;
      b_scale_pass_q <= '0;
    end else if (cmd_eng_abort) begin
      walk_state_q <= WALK_IDLE;
    end else begin
      unique case (walk_state_q)
        WALK_IDLE: begin
          if (cmd_accept) begin
            walk_state_q <= WALK_TAKE;
            pass_first_q <= 1'b1;
            m_left_q <= cmd_seq_mm.m;
            n_left_q <= cmd_seq_mm.n;
            k_left_q <= cmd_seq_mm.k;
            a_tile_q <= addr_t'(cmd_seq_mm.a_addr);
            a_pass_q <= addr_t'(cmd_seq_mm.a_addr);
            b_col_q <= addr_t'(cmd_seq_mm.b_addr);
            b_pass_q <= addr_t'(cmd_seq_mm.b_addr);
            c_col_q <= addr_t'(cmd_seq_mm.c_addr);
            c_tile_q <= addr_t'(cmd_seq_mm.c_addr);
            a_scale_tile_q <= cmd_seq_mm.a_scale_addr;
            a_scale_pass_q <= cmd_seq_mm.a_scale_addr;
            b_scale_col_q <= cmd_seq_mm.b_scale_addr;
            b_scale_pass_q <= cmd_seq_mm.b_scale_addr;
          end
        end

        WALK_TAKE: begin
          if (take_fire) begin
            walk_state_q <= WALK_PASS;
          end
        end

        WALK_PASS: begin
          if (pass_fire && !pass_last) begin
            pass_first_q <= 1'b0;
            k_left_q <= k_left_q - k_pass;
            a_pass_q <= a_pass_q + shape_q.a_step;
            b_pass_q <= b_pass_q + b_stride_pass;
            a_scale_pass_q <= a_scale_pass_q + addr_t'(shape_q.block_step);
            b_scale_pass_q <= b_scale_pass_q + addr_t'(shape_q.block_step);
          end else if (pass_fire) begin
            pass_first_q <= 1'b1;
            k_left_q <= cmd_q.k;
            if (!tile_m_last) begin
              walk_state_q <= WALK_TAKE;
              m_left_q <= m_left_q - HALF_DIM;
              a_tile_q <= a_tile_q + a_stride_m_tile;
              a_pass_q <= a_tile_q + a_stride_m_tile;
              b_pass_q <= b_col_q;
              c_tile_q <= c_tile_q + c_stride_m_tile;
              a_scale_tile_q <= a_scale_tile_q + a_scale_m_tile;
              a_scale_pass_q <= a_scale_tile_q + a_scale_m_tile;
              b_scale_pass_q <= b_scale_col_q;
            end else if (!tile_n_last) begin
              walk_state_q <= WALK_TAKE;
              m_left_q <= cmd_q.m;
              n_left_q <= n_left_q - n_tile;
              a_tile_q <= addr_t'(cmd_q.a_addr);
              a_pass_q <= addr_t'(cmd_q.a_addr);
              b_col_q <= b_col_q + shape_q.b_col_step;
              b_pass_q <= b_col_q + shape_q.b_col_step;
              c_col_q <= c_col_q + c_col_step;
              c_tile_q <= c_col_q + c_col_step;
              a_scale_tile_q <= cmd_q.a_scale_addr;
              a_scale_pass_q <= cmd_q.a_scale_addr;
              b_scale_col_q <= b_scale_col_q + b_scale_n_tile;
              b_scale_pass_q <= b_scale_col_q + b_scale_n_tile;
            end else begin
              walk_state_q <= WALK_IDLE;
            end
          end
        end

        default: walk_state_q <= WALK_IDLE;
      endcase
    end
  end

  // accumulator half, alternating take by take across commands and aborts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
      tile_half_q <= 1'b0;
    end else if (take_fire) begin
      half_q <= !half_q;
      tile_half_q <= half_q;
    end
  end

  // drain queue, forked to the accumulator and the post-processor
  jm_fifo #(
      .T    (jm_drain_t),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (cmd_eng_abort),
      .in_valid (pass_fire && pass_last),
      .in_ready (drain_push_ready),
      .in_data  (drain_cur),
      .out_valid(drain_valid),
      .out_ready(drain_pop),
      .out_data (drain_head),
      .count    (drain_count)
  );

  assign seq_acc_drain_valid = drain_valid && !drain_acc_sent_q && !cmd_eng_abort;
  assign seq_vpu_drain_valid = drain_valid && !drain_vpu_sent_q && !cmd_eng_abort;
  assign seq_acc_drain = drain_head;
  assign seq_vpu_drain = drain_head;
  assign drain_acc_fire = seq_acc_drain_valid && seq_acc_drain_ready;
  assign drain_vpu_fire = seq_vpu_drain_valid && seq_vpu_drain_ready;
  assign drain_pop = drain_valid && !cmd_eng_abort
      && (drain_acc_sent_q || drain_acc_fire) && (drain_vpu_sent_q || drain_vpu_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_acc_sent_q <= 1'b0;
      drain_vpu_sent_q <= 1'b0;
    end else if (cmd_eng_abort || drain_pop) begin
      drain_acc_sent_q <= 1'b0;
      drain_vpu_sent_q <= 1'b0;
    end else begin
      if (drain_acc_fire) begin
        drain_acc_sent_q <= 1'b1;
      end
      if (drain_vpu_fire) begin
        drain_vpu_sent_q <= 1'b1;
      end
    end
  end

  // tiles waiting for their post-processor done
  assign track_cur.job = cmd_q.job;
  assign track_cur.cmd_last = tile_m_last && tile_n_last;

  jm_fifo #(
      .T    (track_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (cmd_eng_abort),
      .in_valid (pass_fire && pass_last),
      .in_ready (track_push_ready),
      .in_data  (track_cur),
      .out_valid(track_valid),
      .out_ready(vpu_seq_done_valid && !cmd_eng_abort),
      .out_data (track_head),
      .count    (track_count)
  );

  // command done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_job_q   <= '0;
    end else begin
      done_valid_q <= vpu_seq_done_valid && track_valid && track_head.cmd_last && !cmd_eng_abort;
      if (vpu_seq_done_valid && track_valid) begin
        done_job_q <= track_head.job;
      end
    end
  end

  always_comb begin
    seq_cmd_done = '0;
    seq_cmd_done.job = done_job_q;
    seq_cmd_done.cause = CAUSE_NONE;
  end
  assign seq_cmd_done_valid = done_valid_q && !cmd_eng_abort;

  // operand prefetch queue, unused while operands sit in the scratchpad
  assign seq_dma_desc_valid = 1'b0;
  assign seq_dma_desc = '0;

  assign seq_cmd_idle = (walk_state_q == WALK_IDLE) && !drain_valid && !track_valid
      && !done_valid_q && feed_seq_idle && acc_seq_idle && vpu_seq_idle;

  // prefetch handshakes and the unbuilt descriptor fields are ignored for now
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{seq_dma_desc_ready, dma_seq_done_valid, dma_seq_done, cmd_q, rows_cur,
                           drain_count, track_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
