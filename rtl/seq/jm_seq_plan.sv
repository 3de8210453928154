module jm_seq_plan
  import jm_pkg::*;
  import jm_seq_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic         start,
    /* verilator lint_off UNUSEDSIGNAL */
    input  jm_mm_desc_t  cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         plan_valid,
    output jm_seq_plan_t plan
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned ROWS_LOG2 = $clog2(cfg::ROWS);
  localparam int unsigned COLS_LOG2 = $clog2(cfg::COLS);
  localparam int unsigned LINE_LOG2 = cfg::LINE_OFS_W;
  localparam int unsigned LINE_BYTES = cfg::LINE_BYTES;
  localparam int unsigned TILE_MIN_LOG2 = (BUILD == JM_BUILD_SMALL) ? 5 : 6;
  localparam int unsigned TILE_MAX_LOG2 = $clog2(ACC_HALF_ROWS);
  localparam int unsigned TILES = TILE_MAX_LOG2 - TILE_MIN_LOG2 + 1;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned PANELS = 3;
  localparam int unsigned NEED_W = 24;
  localparam bit SMALL = (BUILD == JM_BUILD_SMALL);

  typedef logic [NEED_W-1:0] need_t;

  function automatic log_t max_log(log_t value, log_t floor);
    return (value > floor) ? value : floor;
  endfunction

  // row stride exponents of the three buffers
  function automatic log_t a_stride_log2(logic trans, logic fp4, log_t tile, log_t group);
    return trans ? max_log(tile - log_t'(fp4), log_t'(LINE_LOG2)) :
        max_log(group - log_t'(fp4), log_t'(LINE_LOG2));
  endfunction

  function automatic log_t b_stride_log2(logic trans, logic fp4, log_t n_log2, log_t group);
    return trans ? max_log(group - log_t'(fp4), log_t'(LINE_LOG2)) :
        max_log(n_log2 - log_t'(fp4), log_t'(LINE_LOG2));
  endfunction

  // staging bytes for both copies of every buffer
  function automatic need_t need(logic [2:0] in_memory, logic a_trans, logic b_trans, logic fp4,
                                 log_t n_log2, log_t c_log2, log_t tile, log_t group);
    need_t a_size;
    need_t b_size;
    need_t c_size;
    a_size = need_t'(1) << ((a_trans ? group : tile) + a_stride_log2(a_trans, fp4, tile, group));
    b_size = need_t'(1) <<
        ((b_trans ? n_log2 : group) + b_stride_log2(b_trans, fp4, n_log2, group));
    c_size = need_t'(1) << (tile + max_log(n_log2 + c_log2, log_t'(LINE_LOG2)));
    return ((in_memory[0] ? a_size : '0) + (in_memory[1] ? b_size : '0) +
            (in_memory[2] ? c_size : '0)) << 1;
  endfunction

  logic [4:0] valid_q;
  log_t k_log2;
  log_t n_log2;
  log_t c_log2;
  log_t m_log2;
  log_t n_span_log2;
  logic fp4;
  logic fp8;
  logic staged_ab;
  logic staged;
  need_t staging;
  logic [2:0] in_memory;

  assign fp4 = (cmd.a_fmt == FMT_E2M1);
  assign fp8 = (cmd.a_fmt == FMT_E4M3 || cmd.a_fmt == FMT_E5M2) &&
      (cmd.b_fmt == FMT_E4M3 || cmd.b_fmt == FMT_E5M2);
  assign staged_ab = cmd.a_mem || cmd.b_mem;
  assign staged = staged_ab || cmd.c_mem;
  assign staging = need_t'(cmd.staging_bytes);
  assign in_memory = {cmd.c_mem, cmd.b_mem, cmd.a_mem};

  // pass shape
  always_comb begin
    k_log2 = log_t'(ROWS_LOG2);
    n_log2 = log_t'(COLS_LOG2);
    if (fp4) begin
      k_log2 = log_t'(ROWS_LOG2 + 1);
    end else if (fp8 && SMALL) begin
      k_log2 = log_t'(ROWS_LOG2 + 1);
      n_log2 = log_t'(COLS_LOG2 - 1);
    end
    unique case (cmd.out.out_fmt)
      OUT_INT32, OUT_FP32: c_log2 = log_t'(2);
      OUT_BF16: c_log2 = log_t'(1);
      default: c_log2 = log_t'(0);
    endcase
  end

  // M and N rounded up to powers of two
  always_comb begin
    m_log2 = '0;
    n_span_log2 = '0;
    for (int bit_index = 0; bit_index < DIM_W; bit_index++) begin
      if ((cmd.m - dim_t'(1)) >> bit_index != '0) begin
        m_log2 = log_t'(bit_index + 1);
      end
      if ((cmd.n - dim_t'(1)) >> bit_index != '0) begin
        n_span_log2 = log_t'(bit_index + 1);
      end
    end
  end

  // stage 1, tile height of a streamed A from parallel fits at one pass per group, and the
  // size of all of A for one batch, rows of K rounded up to a line
  logic [TILES-1:0] tile_fits;
  log_t tile_pick;
  log_t tile_q;
  log_t m_log2_q;
  log_t n_span_log2_q;
  log_t k_log2_q;
  log_t n_log2_q;
  log_t c_log2_q;
  logic [DIM_W:0] a_row_bytes;
  spad_addr_t a_res_stride;
  logic [35:0] a_res_product;
  need_t a_res_bytes;
  spad_addr_t a_res_stride_q;
  need_t a_res_bytes_q;

  always_comb begin
    tile_pick = log_t'(TILE_MIN_LOG2);
    for (int index = 0; index < TILES; index++) begin
      tile_fits[index] = need(
        in_memory,
        cmd.a_trans,
        cmd.b_trans,
        fp4,
        n_log2,
        c_log2,
        log_t'(TILE_MIN_LOG2 + index),
        k_log2
      ) <= staging;
      if (tile_fits[index] && (index == 0 || log_t'(TILE_MIN_LOG2 + index) <= m_log2)) begin
        tile_pick = log_t'(TILE_MIN_LOG2 + index);
      end
    end
    if (!staged) begin
      tile_pick = log_t'(TILE_MAX_LOG2);
    end
  end

  assign a_row_bytes = fp4 ? (DIM_W + 1)'((cmd.k + dim_t'(1)) >> 1) : (DIM_W + 1)'(cmd.k);
  assign a_res_stride = (spad_addr_t'(a_row_bytes) + spad_addr_t'(LINE_BYTES - 1)) >> LINE_LOG2
      << LINE_LOG2;
  assign a_res_product = 36'(cmd.m) * 36'(a_res_stride);
  assign a_res_bytes = (a_res_product >> NEED_W != '0) ? '1 : need_t'(a_res_product);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_q <= '0;
      m_log2_q <= '0;
      n_span_log2_q <= '0;
      k_log2_q <= '0;
      n_log2_q <= '0;
      c_log2_q <= '0;
      a_res_stride_q <= '0;
      a_res_bytes_q <= '0;
    end else if (valid_q[0]) begin
      tile_q <= tile_pick;
      m_log2_q <= m_log2;
      n_span_log2_q <= n_span_log2;
      k_log2_q <= k_log2;
      n_log2_q <= n_log2;
      c_log2_q <= c_log2;
      a_res_stride_q <= a_res_stride;
      a_res_bytes_q <= a_res_bytes;
    end
  end

  // stage 2, A resident at the largest tile height where it fits beside the B and C buffers
  logic [TILES-1:0] resident_fits;
  logic resident_any;
  log_t resident_pick;
  logic resident_q;
  log_t tile_sel_q;
  need_t room_q;

  always_comb begin
    resident_any  = 1'b0;
    resident_pick = log_t'(TILE_MIN_LOG2);
    for (int index = 0; index < TILES; index++) begin
      resident_fits[index] = cmd.a_mem && !cmd.a_trans && (a_res_bytes_q <= staging) && (need(
        in_memory & 3'b110,
        cmd.a_trans,
        cmd.b_trans,
        fp4,
        n_log2_q,
        c_log2_q,
        log_t'(TILE_MIN_LOG2 + index),
        k_log2_q
      ) <= staging - a_res_bytes_q);
      if (resident_fits[index] && (index == 0 || log_t'(TILE_MIN_LOG2 + index) <= m_log2_q)) begin
        resident_any  = 1'b1;
        resident_pick = log_t'(TILE_MIN_LOG2 + index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_q <= 1'b0;
      tile_sel_q <= '0;
      room_q <= '0;
    end else if (valid_q[1]) begin
      resident_q <= resident_any;
      tile_sel_q <= resident_any ? resident_pick : tile_q;
      room_q <= resident_any ? staging - a_res_bytes_q : staging;
    end
  end

  // stage 3, passes per group, the A buffers left out when A is resident
  logic [2:0] group_memory;
  log_t group_pick;
  log_t group_q;

  assign group_memory = resident_q ? (in_memory & 3'b110) : in_memory;

  always_comb begin
    group_pick = k_log2_q;
    for (int index = 0; index < GROUPS; index++) begin
      if (need(
              group_memory,
              cmd.a_trans,
              cmd.b_trans,
              fp4,
              n_log2_q,
              c_log2_q,
              tile_sel_q,
              k_log2_q + log_t'(index)
          ) <= room_q) begin
        group_pick = k_log2_q + log_t'(index);
      end
    end
    if (!staged_ab) begin
      group_pick = GROUP_LOG2_WHOLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
    end else if (valid_q[2]) begin
      group_q <= group_pick;
    end
  end

  // stage 4, B held in panels when two of them fit beside A and C, a plain panel up to four N
  // tiles wide so that its rows are read in bursts of several beats, and at most half of N so
  // that the second panel is read while the first one is used
  need_t a_and_c;
  logic [PANELS-1:0][NEED_W-1:0] b_panel_bytes;
  logic [PANELS-1:0] b_panel_fits;
  logic [PANELS-1:0][SPAD_ADDR_W-1:0] b_panel_stride;
  logic b_panel_any;
  log_t b_panel_pick;
  logic b_panel_q;
  log_t b_panel_log2_q;
  spad_addr_t b_panel_stride_q;
  spad_addr_t b_panel_size_q;

  assign a_and_c = need(
      group_memory & 3'b101, cmd.a_trans, cmd.b_trans, fp4, n_log2_q, c_log2_q, tile_sel_q, group_q
  );

  always_comb begin
    b_panel_any  = 1'b0;
    b_panel_pick = '0;
    for (int index = 0; index < PANELS; index++) begin
      log_t row_log2;
      row_log2 = b_stride_log2(1'b0, fp4, n_log2_q + log_t'(index), k_log2_q);
      b_panel_stride[index] = cmd.b_trans ? a_res_stride_q : spad_addr_t'(1) << row_log2;
      b_panel_bytes[index] = cmd.b_trans ? need_t'(b_panel_stride[index]) << n_log2_q :
          need_t'(cmd.k) << row_log2;
      b_panel_fits[index] = cmd.b_mem && (b_panel_bytes[index] < (need_t'(1) << (NEED_W - 2)))
          && (a_and_c + (b_panel_bytes[index] << 1) <= room_q);
      if (b_panel_fits[index] && (index == 0 || (!cmd.b_trans
          && n_log2_q + log_t'(index) < n_span_log2_q))) begin
        b_panel_any  = 1'b1;
        b_panel_pick = log_t'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_panel_q <= 1'b0;
      b_panel_log2_q <= '0;
      b_panel_stride_q <= '0;
      b_panel_size_q <= '0;
    end else if (valid_q[3]) begin
      b_panel_q <= b_panel_any;
      b_panel_log2_q <= b_panel_pick;
      b_panel_stride_q <= b_panel_stride[b_panel_pick[$clog2(PANELS)-1:0]];
      b_panel_size_q <= spad_addr_t'(b_panel_bytes[b_panel_pick[$clog2(PANELS)-1:0]]);
    end
  end

  // stage 5, buffer placement from the staging base upwards
  log_t a_log2;
  log_t b_log2;
  log_t c_stride_log2;
  spad_addr_t a_size;
  spad_addr_t b_size;
  spad_addr_t c_size;
  spad_addr_t a_span;
  jm_seq_plan_t plan_next;

  assign a_log2 = a_stride_log2(cmd.a_trans, fp4, tile_sel_q, group_q);
  assign b_log2 = b_stride_log2(cmd.b_trans, fp4, n_log2_q, group_q);
  assign c_stride_log2 = max_log(n_log2_q + c_log2_q, log_t'(LINE_LOG2));
  assign a_size = cmd.a_mem ? spad_addr_t'(1) << ((cmd.a_trans ? group_q : tile_sel_q) + a_log2)
                            : '0;
  assign a_span = resident_q ? spad_addr_t'(a_res_bytes_q) : a_size << 1;
  assign b_size = !cmd.b_mem ? '0 : b_panel_q ? b_panel_size_q :
      spad_addr_t'(1) << ((cmd.b_trans ? n_log2_q : group_q) + b_log2);
  assign c_size = cmd.c_mem ? spad_addr_t'(1) << (tile_sel_q + c_stride_log2) : '0;

  always_comb begin
    plan_next = '0;
    plan_next.k_log2 = k_log2_q;
    plan_next.n_log2 = n_log2_q;
    plan_next.tile_log2 = tile_sel_q;
    plan_next.sub_log2 = log_t'(TILE_MIN_LOG2);
    plan_next.floor_log2 = log_t'(TILE_MIN_LOG2) + log_t'(cmd.a_trans && fp4);
    plan_next.halving = (cmd.k > (dim_t'(8) << k_log2_q));
    plan_next.group_log2 = group_q;
    plan_next.c_log2 = c_log2_q;
    plan_next.resident = resident_q;
    plan_next.b_panel = b_panel_q;
    plan_next.panel_log2 = b_panel_log2_q;
    plan_next.block_step = 3'((DIM_W'(1) << k_log2_q) >> $clog2(BLOCK_K));
    plan_next.scale_stride = (cmd.k + 17'(BLOCK_K - 1)) >> $clog2(BLOCK_K);
    plan_next.a_slot[0] = cmd.staging_base;
    plan_next.a_slot[1] = cmd.staging_base + a_size;
    plan_next.b_slot[0] = cmd.staging_base + a_span;
    plan_next.b_slot[1] = cmd.staging_base + a_span + b_size;
    plan_next.c_slot[0] = cmd.staging_base + a_span + (b_size << 1);
    plan_next.c_slot[1] = cmd.staging_base + a_span + (b_size << 1) + c_size;
    plan_next.a_slot_stride = resident_q ? a_res_stride_q : spad_addr_t'(1) << a_log2;
    plan_next.b_slot_stride = b_panel_q ? b_panel_stride_q : spad_addr_t'(1) << b_log2;
    plan_next.c_slot_stride = spad_addr_t'(1) << c_stride_log2;
    plan_next.c_unit_shift = tile_sel_q - log_t'(C_UNITS_LOG2 - 1) + c_stride_log2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan <= '0;
    end else if (valid_q[4]) begin
      plan <= plan_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (abort) begin
      valid_q <= '0;
    end else if (start || (valid_q != '0)) begin
      valid_q <= {valid_q[3:0], start};
    end
  end

  // plan is read one cycle after its last stage
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (valid_q[4] || done_q) begin
      done_q <= valid_q[4] && !abort;
    end
  end

  assign plan_valid = done_q;

endmodule
