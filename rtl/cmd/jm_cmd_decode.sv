module jm_cmd_decode
  import jm_pkg::*;
  import jm_cmd_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic        in_valid,
    output logic        in_ready,
    input  jm_cmd_raw_t in_cmd,

    output logic        out_valid,
    input  logic        out_ready,
    output jm_cmd_dec_t out_cmd
);

  typedef jm_cfg#(BUILD) cfg;

  localparam int unsigned STAGES = 5;
  localparam int unsigned SPAD_BYTES = cfg::SPAD_BYTES;
  localparam int unsigned LINE_OFS_W = cfg::LINE_OFS_W;
  localparam int unsigned LINE_BYTES = cfg::LINE_BYTES;
  localparam int unsigned SUM_W = EXT_PRODUCT_W + 1;
  localparam logic [EXT_END_W-1:0] SPAD_LIMIT = EXT_END_W'(SPAD_BYTES);
  localparam logic [EXT_END_W-1:0] MEM_LIMIT = EXT_END_W'(1) << AXI_ADDR_W;

  function automatic logic is_int(jm_in_fmt_e fmt);
    return (fmt == FMT_INT8) || (fmt == FMT_UINT8);
  endfunction

  typedef struct packed {
    jm_cmd_raw_t raw;
    jm_cmd_kind_e kind;
    logic opcode_bad;
    logic field_bad;
    logic check_stride;
    jm_extent_t [EXTENT_UNITS-1:0] unit;
  } stage1_t;

  typedef struct packed {
    logic used;
    logic in_memory;
    logic [EXT_BASE_W-1:0] base;
    logic [EXT_LEN_W-1:0] len;
    logic [EXT_PRODUCT_W-1:0] p1;
    logic [EXT_PRODUCT_W-1:0] p2;
  } product_t;

  typedef struct packed {
    logic used;
    logic in_memory;
    logic [SUM_W-1:0] sum_a;
    logic [SUM_W-1:0] sum_b;
  } partial_t;

  typedef struct packed {
    logic used;
    logic in_memory;
    logic [EXT_END_W-1:0] extent_end;
  } extent_end_t;

  typedef struct packed {
    jm_cmd_raw_t raw;
    jm_cmd_kind_e kind;
    logic opcode_bad;
    logic field_bad;
  } carry_t;

  // stage handshake
  // a stage moves only into an empty stage, so no ready path runs through the pipeline and
  // the dispatch decision never reaches the prefetch buffer in the same cycle
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] move;

  always_comb begin
    move[STAGES-1] = valid_q[STAGES-1] && out_ready;
    for (int i = 0; i < STAGES - 1; i++) begin
      move[i] = valid_q[i] && !valid_q[i+1];
    end
  end

  assign in_ready  = !valid_q[0];
  assign out_valid = valid_q[STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= (valid_q[0] && !move[0]) || (in_valid && in_ready);
      for (int i = 1; i < STAGES; i++) begin
        valid_q[i] <= (valid_q[i] && !move[i]) || move[i-1];
      end
    end
  end

  // field checks
  /* verilator lint_off UNUSEDSIGNAL */
  // layout views of one command, each read only for its own fields
  jm_cmd_dma_t dma;
  jm_cmd_mm_t mm;
  jm_cmd_pp_t pp;
  jm_cmd_sem_t sem;
  jm_cmd_misc_t misc;
  /* verilator lint_on UNUSEDSIGNAL */
  stage1_t s1_next;
  logic [16:0] a_elems;
  logic [16:0] b_elems;
  logic [16:0] a_row_bytes;
  logic [16:0] b_row_bytes;
  logic [18:0] c_row_bytes;
  logic [15:0] a_rows_m1;
  logic [15:0] b_rows_m1;
  logic [16:0] m_count;
  logic [16:0] n_count;
  logic [11:0] k_blocks;
  logic mm_legal_fields;
  logic a_int;
  logic b_int;
  logic mm_reserved_ok;
  logic mm_codes_ok;
  logic mm_pairing_ok;
  logic mm_raw_out_ok;
  logic mm_scales_ok;
  logic a_aligned;
  logic b_aligned;
  logic c_aligned;
  logic mm_vec_aligned;
  logic mm_supported;
  logic dma_legal_fields;
  logic sem_legal_fields;
  logic misc_legal_fields;
  jm_opcode_e opcode;

  assign dma = jm_cmd_dma_t'(in_cmd.data);
  assign mm = jm_cmd_mm_t'(in_cmd.data);
  assign pp = jm_cmd_pp_t'(in_cmd.data);
  assign sem = jm_cmd_sem_t'(in_cmd.data);
  assign misc = jm_cmd_misc_t'(in_cmd.data);
  assign opcode = jm_opcode_e'(in_cmd.data[7:0]);

  assign m_count = 17'(mm.m_minus1) + 17'd1;
  assign n_count = 17'(mm.n_minus1) + 17'd1;
  assign k_blocks = 12'(mm.k_minus1 >> 5) + 12'd1;
  assign a_elems = mm.a_trans ? m_count : 17'(mm.k_minus1) + 17'd1;
  assign b_elems = mm.b_trans ? 17'(mm.k_minus1) + 17'd1 : n_count;
  assign a_row_bytes = (mm.a_fmt == FMT_E2M1) ? 17'((18'(a_elems) + 18'd1) >> 1) : a_elems;
  assign b_row_bytes = (mm.b_fmt == FMT_E2M1) ? 17'((18'(b_elems) + 18'd1) >> 1) : b_elems;
  assign a_rows_m1 = mm.a_trans ? mm.k_minus1 : mm.m_minus1;
  assign b_rows_m1 = mm.b_trans ? mm.n_minus1 : mm.k_minus1;

  always_comb begin
    case (mm.out.out_fmt)
      OUT_INT32, OUT_FP32: c_row_bytes = 19'(n_count) << 2;
      OUT_BF16: c_row_bytes = 19'(n_count) << 1;
      default: c_row_bytes = 19'(n_count);
    endcase
  end

  assign dma_legal_fields = (dma.flags == '0) && (dma.reserved == '0) &&
      (dma.row_bytes != '0) && (dma.row_bytes <= 32'(SPAD_BYTES)) &&
      (dma.count1 != '0) && (dma.count2 != '0) && (dma.mem_addr[63:AXI_ADDR_W] == '0) &&
      (dma.spad_stride1 < 32'(SPAD_BYTES)) && (dma.spad_stride2 < 32'(SPAD_BYTES));

  assign a_int = is_int(mm.a_fmt);
  assign b_int = is_int(mm.b_fmt);
  assign mm_reserved_ok = !mm.reserved_flag && !mm.out.reserved && (mm.reserved6 == '0) &&
      (mm.reserved7 == '0);
  assign mm_codes_ok = (mm.a_fmt <= FMT_E2M1) && (mm.b_fmt <= FMT_E2M1) &&
      (mm.out.out_fmt <= OUT_INT8) && (mm.sfu_fn <= SFU_RSQRT);
  assign mm_pairing_ok = (a_int == b_int) && ((mm.a_fmt == FMT_E2M1) == (mm.b_fmt == FMT_E2M1));
  assign mm_raw_out_ok = (mm.out.out_fmt != OUT_INT32) ||
      (a_int && !mm.out.chan_scale && !mm.out.bias && (mm.sfu_fn == SFU_NONE));
  assign mm_scales_ok = !(mm.a_scaled && a_int) && !(mm.b_scaled && b_int);
  assign a_aligned = mm.a_mem || ((mm.a_addr[LINE_OFS_W-1:0] | mm.a_stride[LINE_OFS_W-1:0]) == '0);
  assign b_aligned = mm.b_mem || ((mm.b_addr[LINE_OFS_W-1:0] | mm.b_stride[LINE_OFS_W-1:0]) == '0);
  assign c_aligned = mm.c_mem || ((mm.c_addr[LINE_OFS_W-1:0] | mm.c_stride[LINE_OFS_W-1:0]) == '0);
  assign mm_vec_aligned = !(mm.out.chan_scale || mm.out.bias) ||
      (mm.vec_addr[LINE_OFS_W-1:0] == '0);
  assign mm_legal_fields = mm_reserved_ok && mm_codes_ok && mm_pairing_ok && mm_raw_out_ok &&
      mm_scales_ok && a_aligned && b_aligned && c_aligned && mm_vec_aligned;

  // smallest staging region, two buffers of each operand in memory at the smallest tile and
  // one pass per K group
  localparam int unsigned STAGE_TILE_LOG2 = (BUILD == JM_BUILD_SMALL) ? 5 : 6;
  localparam int unsigned STAGE_ROWS_LOG2 = $clog2(cfg::ROWS);

  function automatic logic [4:0] floor_line(logic [4:0] value);
    return (value > 5'(LINE_OFS_W)) ? value : 5'(LINE_OFS_W);
  endfunction

  logic stage_fp4;
  logic stage_split;
  logic [4:0] stage_k_log2;
  logic [4:0] stage_n_log2;
  logic [4:0] stage_c_log2;
  logic [4:0] stage_a_log2;
  logic [4:0] stage_b_log2;
  logic [4:0] stage_c_size_log2;
  logic [21:0] stage_need;
  logic mm_staging_size_ok;

  assign stage_fp4 = (mm.a_fmt == FMT_E2M1);
  assign stage_split = (BUILD == JM_BUILD_SMALL) && !a_int && !stage_fp4;
  assign stage_k_log2 = 5'(STAGE_ROWS_LOG2) + 5'(stage_fp4 || stage_split);
  assign stage_n_log2 = 5'(STAGE_ROWS_LOG2) - 5'(stage_split);
  assign stage_c_log2 = (mm.out.out_fmt == OUT_INT32 || mm.out.out_fmt == OUT_FP32) ? 5'd2 :
      (mm.out.out_fmt == OUT_BF16) ? 5'd1 : 5'd0;
  assign stage_a_log2 = mm.a_trans ?
      stage_k_log2 + floor_line(5'(STAGE_TILE_LOG2) - 5'(stage_fp4)) :
      5'(STAGE_TILE_LOG2) + floor_line(stage_k_log2 - 5'(stage_fp4));
  assign stage_b_log2 = mm.b_trans ?
      stage_n_log2 + floor_line(stage_k_log2 - 5'(stage_fp4)) :
      stage_k_log2 + floor_line(stage_n_log2 - 5'(stage_fp4));
  assign stage_c_size_log2 = 5'(STAGE_TILE_LOG2) + floor_line(stage_n_log2 + stage_c_log2);
  assign stage_need = ((mm.a_mem ? 22'd1 << stage_a_log2 : 22'd0) +
      (mm.b_mem ? 22'd1 << stage_b_log2 : 22'd0) +
      (mm.c_mem ? 22'd1 << stage_c_size_log2 : 22'd0)) << 1;
  assign mm_staging_size_ok = !(mm.a_mem || mm.b_mem || mm.c_mem) ||
      ({2'b00, mm.staging_kib, 10'd0} >= stage_need);

  // a staging region too small for the operands in memory fails with FIELD
  assign mm_supported = mm_staging_size_ok;

  // post-process fields, raw INT32 output is a plain copy of integer values
  logic [16:0] pp_cols;
  logic [18:0] pp_src_row_bytes;
  logic [18:0] pp_dst_row_bytes;
  logic pp_row_value;
  logic pp_reduce;
  logic pp_vectors;
  logic pp_aligned;
  logic pp_legal_fields;

  assign pp_cols = 17'(pp.cols_minus1) + 17'd1;
  assign pp_src_row_bytes = (pp.in_fmt == PP_IN_BF16) ? 19'(pp_cols) << 1 : 19'(pp_cols) << 2;
  always_comb begin
    case (pp.out_fmt)
      OUT_INT32, OUT_FP32: pp_dst_row_bytes = 19'(pp_cols) << 2;
      OUT_BF16: pp_dst_row_bytes = 19'(pp_cols) << 1;
      default: pp_dst_row_bytes = 19'(pp_cols);
    endcase
  end
  assign pp_row_value = pp.sub_exp || pp.normalize;
  assign pp_reduce = pp.row_max || pp.row_sum;
  assign pp_vectors = pp.chan_scale || pp.bias;
  assign pp_aligned = ((pp.src_addr[LINE_OFS_W-1:0] | pp.dst_addr[LINE_OFS_W-1:0] |
      pp.src_stride[LINE_OFS_W-1:0] | pp.dst_stride[LINE_OFS_W-1:0]) == '0) &&
      (!pp_row_value || (pp.row_value_addr[1:0] == '0)) &&
      (!pp_reduce || (pp.red_addr[1:0] == '0)) &&
      (!pp_vectors || (pp.vec_addr[LINE_OFS_W-1:0] == '0));
  assign pp_legal_fields = (pp.reserved == '0) && (pp.reserved_flags == '0) &&
      (pp.reserved5 == '0) && (pp.reserved6 == '0) && (pp.in_fmt <= PP_IN_BF16) &&
      (pp.out_fmt <= OUT_INT8) && (pp.sfu_fn <= SFU_RSQRT) &&
      !(pp.sub_exp && (pp.sfu_fn != SFU_NONE)) && !(pp.row_max && pp.row_sum) &&
      ((pp.out_fmt != OUT_INT32) || ((pp.in_fmt == PP_IN_INT32 || pp.in_fmt == PP_IN_UINT32) &&
      !pp_row_value && !pp_reduce && !pp_vectors && (pp.sfu_fn == SFU_NONE))) && pp_aligned;

  assign sem_legal_fields = (sem.reserved == '0) && (sem.reserved12 == '0) &&
      (sem.reserved5 == '0) && (sem.reserved4 == '0) && (sem.reserved_flags == '0) &&
      ((opcode == OP_SEM_SIGNAL && sem.mem_write) ?
       ((sem.mem_addr[1:0] == 2'b00) && (sem.mem_addr[63:AXI_ADDR_W] == '0)) :
       (!sem.mem_write && (sem.mem_addr == '0)));

  assign misc_legal_fields = (misc.flags == '0) && (misc.reserved == '0) &&
      (misc.reserved4 == '0) && ((opcode == OP_INTERRUPT) || (misc.vector == '0));

  always_comb begin
    s1_next = '0;
    s1_next.raw = in_cmd;
    s1_next.kind = KIND_FAIL;
    s1_next.opcode_bad = 1'b0;
    s1_next.field_bad = 1'b0;
    s1_next.check_stride = 1'b0;
    case (opcode)
      OP_LOAD, OP_STORE: begin
        s1_next.kind = KIND_DMA;
        s1_next.field_bad = !dma_legal_fields;
        s1_next.unit[0] = '{
            used: 1'b1,
            in_memory: 1'b1,
            base: dma.mem_addr[AXI_ADDR_W-1:0],
            len: EXT_LEN_W'(dma.row_bytes),
            x1: EXT_X_W'(dma.count1 - 16'd1),
            y1: dma.mem_stride1,
            x2: EXT_X_W'(dma.count2 - 16'd1),
            y2: dma.mem_stride2
        };
        s1_next.unit[1] = '{
            used: 1'b1,
            in_memory: 1'b0,
            base: EXT_BASE_W'(dma.spad_addr),
            len: EXT_LEN_W'(dma.row_bytes),
            x1: EXT_X_W'(dma.count1 - 16'd1),
            y1: dma.spad_stride1,
            x2: EXT_X_W'(dma.count2 - 16'd1),
            y2: dma.spad_stride2
        };
      end
      OP_MATMUL: begin
        s1_next.kind = KIND_MM;
        s1_next.field_bad = !mm_legal_fields || !mm_supported;
        s1_next.check_stride = 1'b1;
        s1_next.unit[0] = '{
            used: 1'b1,
            in_memory: mm.a_mem,
            base: mm.a_addr,
            len: EXT_LEN_W'(a_row_bytes),
            x1: EXT_X_W'(a_rows_m1),
            y1: EXT_Y_W'(mm.a_stride),
            x2: EXT_X_W'(mm.batch_minus1),
            y2: EXT_Y_W'({mm.a_batch_stride64, 6'd0})
        };
        s1_next.unit[1] = '{
            used: 1'b1,
            in_memory: mm.b_mem,
            base: mm.b_addr,
            len: EXT_LEN_W'(b_row_bytes),
            x1: EXT_X_W'(b_rows_m1),
            y1: EXT_Y_W'(mm.b_stride),
            x2: EXT_X_W'(mm.batch_minus1),
            y2: EXT_Y_W'({mm.b_batch_stride64, 6'd0})
        };
        s1_next.unit[2] = '{
            used: 1'b1,
            in_memory: mm.c_mem,
            base: mm.c_addr,
            len: EXT_LEN_W'(c_row_bytes),
            x1: EXT_X_W'(mm.m_minus1),
            y1: EXT_Y_W'(mm.c_stride),
            x2: EXT_X_W'(mm.batch_minus1),
            y2: EXT_Y_W'({mm.c_batch_stride64, 6'd0})
        };
        s1_next.unit[3] = '{
            used: mm.a_scaled,
            in_memory: 1'b0,
            base: EXT_BASE_W'(mm.a_scale_addr),
            len: '0,
            x1: m_count,
            y1: EXT_Y_W'(k_blocks),
            x2: '0,
            y2: '0
        };
        s1_next.unit[4] = '{
            used: mm.b_scaled,
            in_memory: 1'b0,
            base: EXT_BASE_W'(mm.b_scale_addr),
            len: '0,
            x1: n_count,
            y1: EXT_Y_W'(k_blocks),
            x2: '0,
            y2: '0
        };
        s1_next.unit[5] = '{
            used: mm.out.chan_scale || mm.out.bias,
            in_memory: 1'b0,
            base: EXT_BASE_W'(mm.vec_addr),
            len: '0,
            x1: mm.out.chan_scale ? EXT_X_W'(mm.n_minus1 >> (LINE_OFS_W - 2)) + 1'b1 : '0,
            y1: EXT_Y_W'(LINE_BYTES),
            x2: mm.out.bias ? n_count : '0,
            y2: EXT_Y_W'(4)
        };
      end
      OP_POSTPROC: begin
        s1_next.kind = KIND_PP;
        s1_next.field_bad = !pp_legal_fields;
        s1_next.check_stride = (pp.rows_minus1 != '0);
        s1_next.unit[0] = '{
            used: 1'b1,
            in_memory: 1'b0,
            base: EXT_BASE_W'(pp.src_addr),
            len: EXT_LEN_W'(pp_src_row_bytes),
            x1: EXT_X_W'(pp.rows_minus1),
            y1: EXT_Y_W'(pp.src_stride),
            x2: '0,
            y2: '0
        };
        s1_next.unit[1] = '{
            used: 1'b1,
            in_memory: 1'b0,
            base: EXT_BASE_W'(pp.dst_addr),
            len: EXT_LEN_W'(pp_dst_row_bytes),
            x1: EXT_X_W'(pp.rows_minus1),
            y1: EXT_Y_W'(pp.dst_stride),
            x2: '0,
            y2: '0
        };
        s1_next.unit[2] = '{
            used: pp_row_value,
            in_memory: 1'b0,
            base: EXT_BASE_W'(pp.row_value_addr),
            len: EXT_LEN_W'(4),
            x1: EXT_X_W'(pp.rows_minus1),
            y1: EXT_Y_W'(4),
            x2: '0,
            y2: '0
        };
        s1_next.unit[3] = '{
            used: pp_reduce,
            in_memory: 1'b0,
            base: EXT_BASE_W'(pp.red_addr),
            len: EXT_LEN_W'(4),
            x1: EXT_X_W'(pp.rows_minus1),
            y1: EXT_Y_W'(4),
            x2: '0,
            y2: '0
        };
        s1_next.unit[5] = '{
            used: pp_vectors,
            in_memory: 1'b0,
            base: EXT_BASE_W'(pp.vec_addr),
            len: '0,
            x1: pp.chan_scale ? EXT_X_W'(pp.cols_minus1 >> (LINE_OFS_W - 2)) + 1'b1 : '0,
            y1: EXT_Y_W'(LINE_BYTES),
            x2: pp.bias ? EXT_X_W'(pp_cols) : '0,
            y2: EXT_Y_W'(4)
        };
      end
      OP_SEM_WAIT: begin
        s1_next.kind = KIND_WAIT;
        s1_next.field_bad = !sem_legal_fields;
      end
      OP_SEM_SIGNAL: begin
        s1_next.kind = KIND_SIGNAL;
        s1_next.field_bad = !sem_legal_fields;
      end
      OP_FENCE: begin
        s1_next.kind = KIND_FENCE;
        s1_next.field_bad = !misc_legal_fields;
      end
      OP_INTERRUPT: begin
        s1_next.kind = KIND_INTERRUPT;
        s1_next.field_bad = !misc_legal_fields;
      end
      default: s1_next.opcode_bad = 1'b1;
    endcase
  end

  // stage 1 register
  stage1_t s1_q;

  always_ff @(posedge clk) begin
    if (in_ready) begin
      s1_q <= s1_next;
    end
  end

  // stage 2, products and stride checks
  product_t [EXTENT_UNITS-1:0] s2_q;
  carry_t s2_carry_q;
  logic stride_short;

  always_comb begin
    stride_short = 1'b0;
    for (int u = 0; u < 3; u++) begin
      if (s1_q.check_stride && !s1_q.unit[u].in_memory &&
          (s1_q.unit[u].y1 < EXT_Y_W'(s1_q.unit[u].len))) begin
        stride_short = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move[0]) begin
      s2_carry_q.raw <= s1_q.raw;
      s2_carry_q.kind <= s1_q.kind;
      s2_carry_q.opcode_bad <= s1_q.opcode_bad;
      s2_carry_q.field_bad <= s1_q.field_bad || stride_short;
      for (int u = 0; u < EXTENT_UNITS; u++) begin
        s2_q[u].used <= s1_q.unit[u].used;
        s2_q[u].in_memory <= s1_q.unit[u].in_memory;
        s2_q[u].base <= s1_q.unit[u].base;
        s2_q[u].len <= s1_q.unit[u].len;
        s2_q[u].p1 <= EXT_PRODUCT_W'(s1_q.unit[u].x1) * EXT_PRODUCT_W'(s1_q.unit[u].y1);
        s2_q[u].p2 <= EXT_PRODUCT_W'(s1_q.unit[u].x2) * EXT_PRODUCT_W'(s1_q.unit[u].y2);
      end
    end
  end

  // stage 3, pair sums
  partial_t [EXTENT_UNITS-1:0] s3_q;
  carry_t s3_carry_q;

  always_ff @(posedge clk) begin
    if (move[1]) begin
      s3_carry_q <= s2_carry_q;
      for (int u = 0; u < EXTENT_UNITS; u++) begin
        s3_q[u].used <= s2_q[u].used;
        s3_q[u].in_memory <= s2_q[u].in_memory;
        s3_q[u].sum_a <= SUM_W'(s2_q[u].p1) + SUM_W'(s2_q[u].p2);
        s3_q[u].sum_b <= SUM_W'(s2_q[u].base) + SUM_W'(s2_q[u].len);
      end
    end
  end

  // stage 4, extent end
  extent_end_t [EXTENT_UNITS-1:0] s4_q;
  carry_t s4_carry_q;

  always_ff @(posedge clk) begin
    if (move[2]) begin
      s4_carry_q <= s3_carry_q;
      for (int u = 0; u < EXTENT_UNITS; u++) begin
        s4_q[u].used <= s3_q[u].used;
        s4_q[u].in_memory <= s3_q[u].in_memory;
        s4_q[u].extent_end <= EXT_END_W'(s3_q[u].sum_a) + EXT_END_W'(s3_q[u].sum_b);
      end
    end
  end

  // stage 5, limits and the decoded command
  logic range_bad;
  logic memory_bad;
  jm_cmd_dec_t decoded;
  jm_range_t [RANGES-1:0] decoded_ranges;
  /* verilator lint_off UNUSEDSIGNAL */
  jm_cmd_dma_t s4_dma;
  jm_cmd_mm_t s4_mm;
  jm_cmd_pp_t s4_pp;
  jm_cmd_sem_t s4_sem;
  jm_cmd_misc_t s4_misc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s4_dma  = jm_cmd_dma_t'(s4_carry_q.raw.data);
  assign s4_mm   = jm_cmd_mm_t'(s4_carry_q.raw.data);
  assign s4_pp   = jm_cmd_pp_t'(s4_carry_q.raw.data);
  assign s4_sem  = jm_cmd_sem_t'(s4_carry_q.raw.data);
  assign s4_misc = jm_cmd_misc_t'(s4_carry_q.raw.data);

  // staging region against the scratchpad end and every scratchpad unit, batches included
  logic staged;
  logic [EXT_END_W-1:0] stage_low;
  logic [EXT_END_W-1:0] stage_high;
  logic [EXTENT_UNITS-1:0][EXT_END_W-1:0] unit_base;
  logic staging_overlap;
  logic staging_past_end;

  assign staged = (s4_carry_q.kind == KIND_MM) && (s4_mm.a_mem || s4_mm.b_mem || s4_mm.c_mem);
  assign stage_low = EXT_END_W'({s4_mm.staging_base64, 6'd0});
  assign stage_high = stage_low + EXT_END_W'({s4_mm.staging_kib, 10'd0});
  assign unit_base[0] = EXT_END_W'(s4_mm.a_addr);
  assign unit_base[1] = EXT_END_W'(s4_mm.b_addr);
  assign unit_base[2] = EXT_END_W'(s4_mm.c_addr);
  assign unit_base[3] = EXT_END_W'(s4_mm.a_scale_addr);
  assign unit_base[4] = EXT_END_W'(s4_mm.b_scale_addr);
  assign unit_base[5] = EXT_END_W'(s4_mm.vec_addr);
  assign staging_past_end = staged && (stage_high > SPAD_LIMIT);

  always_comb begin
    staging_overlap = 1'b0;
    for (int u = 0; u < 6; u++) begin
      if (staged && s4_q[u].used && !s4_q[u].in_memory && (unit_base[u] < stage_high) &&
          (s4_q[u].extent_end > stage_low)) begin
        staging_overlap = 1'b1;
      end
    end
  end

  always_comb begin
    range_bad  = 1'b0;
    memory_bad = 1'b0;
    for (int u = 0; u < EXTENT_UNITS; u++) begin
      if (s4_q[u].used && s4_q[u].in_memory && (s4_q[u].extent_end > MEM_LIMIT)) begin
        memory_bad = 1'b1;
      end
      if (s4_q[u].used && !s4_q[u].in_memory && (s4_q[u].extent_end > SPAD_LIMIT)) begin
        range_bad = 1'b1;
      end
    end
  end

  always_comb begin
    decoded = '0;
    decoded.slot = s4_carry_q.raw.slot;
    decoded.tag = s4_dma.tag;
    decoded.kind = s4_carry_q.kind;
    decoded.cause = CAUSE_NONE;
    decoded.err_addr = '0;
    if (s4_carry_q.raw.cause != CAUSE_NONE) begin
      decoded.cause = s4_carry_q.raw.cause;
      decoded.err_addr = s4_carry_q.raw.addr;
    end else if (s4_carry_q.opcode_bad) begin
      decoded.cause = CAUSE_OPCODE;
    end else if (s4_carry_q.field_bad || memory_bad || staging_overlap) begin
      decoded.cause = CAUSE_FIELD;
    end else if (range_bad || staging_past_end) begin
      decoded.cause = CAUSE_RANGE;
    end
    if (decoded.cause != CAUSE_NONE) begin
      decoded.kind = KIND_FAIL;
    end

    decoded.dma.job.slot = s4_carry_q.raw.slot;
    decoded.dma.store = (s4_dma.opcode == 8'(OP_STORE));
    decoded.dma.mem_addr = s4_dma.mem_addr[AXI_ADDR_W-1:0];
    decoded.dma.spad_addr = s4_dma.spad_addr[SPAD_ADDR_W-1:0];
    decoded.dma.row_bytes = s4_dma.row_bytes[SPAD_ADDR_W:0];
    decoded.dma.count1 = s4_dma.count1;
    decoded.dma.count2 = s4_dma.count2;
    decoded.dma.mem_stride1 = s4_dma.mem_stride1;
    decoded.dma.mem_stride2 = s4_dma.mem_stride2;
    decoded.dma.spad_stride1 = s4_dma.spad_stride1[SPAD_ADDR_W-1:0];
    decoded.dma.spad_stride2 = s4_dma.spad_stride2[SPAD_ADDR_W-1:0];

    decoded.mm.job.slot = s4_carry_q.raw.slot;
    decoded.mm.a_fmt = s4_mm.a_fmt;
    decoded.mm.b_fmt = s4_mm.b_fmt;
    decoded.mm.out = s4_mm.out;
    decoded.mm.sfu_fn = s4_mm.sfu_fn;
    decoded.mm.a_trans = s4_mm.a_trans;
    decoded.mm.b_trans = s4_mm.b_trans;
    decoded.mm.a_scaled = s4_mm.a_scaled;
    decoded.mm.b_scaled = s4_mm.b_scaled;
    decoded.mm.a_mem = s4_mm.a_mem;
    decoded.mm.b_mem = s4_mm.b_mem;
    decoded.mm.c_mem = s4_mm.c_mem;
    decoded.mm.m = 17'(s4_mm.m_minus1) + 17'd1;
    decoded.mm.n = 17'(s4_mm.n_minus1) + 17'd1;
    decoded.mm.k = 17'(s4_mm.k_minus1) + 17'd1;
    decoded.mm.batch = 17'(s4_mm.batch_minus1) + 17'd1;
    decoded.mm.a_addr = s4_mm.a_addr;
    decoded.mm.b_addr = s4_mm.b_addr;
    decoded.mm.c_addr = s4_mm.c_addr;
    decoded.mm.a_stride = s4_mm.a_stride;
    decoded.mm.b_stride = s4_mm.b_stride;
    decoded.mm.c_stride = s4_mm.c_stride;
    decoded.mm.a_batch_stride = {s4_mm.a_batch_stride64, 6'd0};
    decoded.mm.b_batch_stride = {s4_mm.b_batch_stride64, 6'd0};
    decoded.mm.c_batch_stride = {s4_mm.c_batch_stride64, 6'd0};
    decoded.mm.a_scale_addr = s4_mm.a_scale_addr[SPAD_ADDR_W-1:0];
    decoded.mm.b_scale_addr = s4_mm.b_scale_addr[SPAD_ADDR_W-1:0];
    decoded.mm.vec_addr = s4_mm.vec_addr[SPAD_ADDR_W-1:0];
    decoded.mm.staging_base = {s4_mm.staging_base64, 6'd0};
    decoded.mm.staging_bytes = {1'b0, s4_mm.staging_kib, 10'd0};

    decoded.pp.job.slot = s4_carry_q.raw.slot;
    decoded.pp.row_max = s4_pp.row_max;
    decoded.pp.row_sum = s4_pp.row_sum;
    decoded.pp.sub_exp = s4_pp.sub_exp;
    decoded.pp.normalize = s4_pp.normalize;
    decoded.pp.chan_scale = s4_pp.chan_scale;
    decoded.pp.bias = s4_pp.bias;
    decoded.pp.in_fmt = s4_pp.in_fmt;
    decoded.pp.out_fmt = s4_pp.out_fmt;
    decoded.pp.sfu_fn = s4_pp.sfu_fn;
    decoded.pp.ovf_nan = s4_pp.ovf_nan;
    decoded.pp.rows = 17'(s4_pp.rows_minus1) + 17'd1;
    decoded.pp.cols = 17'(s4_pp.cols_minus1) + 17'd1;
    decoded.pp.src_addr = s4_pp.src_addr[SPAD_ADDR_W-1:0];
    decoded.pp.dst_addr = s4_pp.dst_addr[SPAD_ADDR_W-1:0];
    decoded.pp.src_stride = s4_pp.src_stride[SPAD_ADDR_W-1:0];
    decoded.pp.dst_stride = s4_pp.dst_stride[SPAD_ADDR_W-1:0];
    decoded.pp.row_value_addr = s4_pp.row_value_addr[SPAD_ADDR_W-1:0];
    decoded.pp.red_addr = s4_pp.red_addr[SPAD_ADDR_W-1:0];
    decoded.pp.vec_addr = s4_pp.vec_addr[SPAD_ADDR_W-1:0];

    decoded.sem = s4_sem.sem;
    decoded.value = s4_sem.value;
    decoded.mem_write = s4_sem.mem_write;
    decoded.mem_addr = s4_sem.mem_addr[AXI_ADDR_W-1:0];
    decoded.vector = s4_misc.vector;
  end

  // scoreboard ranges, the bounding range of every scratchpad unit
  logic [SPAD_ADDR_W-1:0] staging_base;

  assign staging_base = {s4_mm.staging_base64, 6'd0};

  always_comb begin
    for (int u = 0; u < EXTENT_UNITS; u++) begin
      decoded_ranges[u].used = s4_q[u].used && !s4_q[u].in_memory;
      decoded_ranges[u].write = 1'b0;
      decoded_ranges[u].base = '0;
      decoded_ranges[u].range_end = s4_q[u].extent_end[SPAD_ADDR_W:0];
    end
    decoded_ranges[RANGE_STAGING] = '0;
    case (s4_carry_q.kind)
      KIND_DMA: begin
        decoded_ranges[1].write = (s4_dma.opcode == 8'(OP_LOAD));
        decoded_ranges[1].base  = s4_dma.spad_addr[SPAD_ADDR_W-1:0];
      end
      KIND_MM: begin
        decoded_ranges[0].base = s4_mm.a_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[1].base = s4_mm.b_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[2].write = 1'b1;
        decoded_ranges[2].base = s4_mm.c_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[3].base = s4_mm.a_scale_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[4].base = s4_mm.b_scale_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[5].base = s4_mm.vec_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[RANGE_STAGING] = '{
            used: s4_mm.a_mem || s4_mm.b_mem || s4_mm.c_mem,
            write: 1'b1,
            base: staging_base,
            range_end: {1'b0, staging_base} + {1'b0, s4_mm.staging_kib, 10'd0}
        };
      end
      KIND_PP: begin
        decoded_ranges[0].base = s4_pp.src_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[1].write = 1'b1;
        decoded_ranges[1].base = s4_pp.dst_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[2].base = s4_pp.row_value_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[3].write = 1'b1;
        decoded_ranges[3].base = s4_pp.red_addr[SPAD_ADDR_W-1:0];
        decoded_ranges[5].base = s4_pp.vec_addr[SPAD_ADDR_W-1:0];
      end
      default: decoded_ranges = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (move[3]) begin
      out_cmd <= decoded;
      out_cmd.ranges <= decoded_ranges;
    end
  end

endmodule
