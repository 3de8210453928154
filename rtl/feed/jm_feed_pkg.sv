package jm_feed_pkg;

  import jm_pkg::*;

  localparam int unsigned FEED_OFS_W = 6;
  localparam logic [7:0] SCALE_ONE = 8'h7F;

  // travels with every line read from request to landing buffer
  typedef struct packed {
    logic trans;
    logic scale;
    logic [FEED_OFS_W-1:0] offset;
  } jm_feed_meta_t;

  function automatic logic feed_is_fp8(jm_in_fmt_e fmt);
    return (fmt == FMT_E4M3) || (fmt == FMT_E5M2);
  endfunction

  function automatic logic feed_is_fp4(jm_in_fmt_e fmt);
    return fmt == FMT_E2M1;
  endfunction

  // small build FP8 runs the array as two halves
  function automatic logic feed_split(jm_build_e build, jm_in_fmt_e a_fmt, jm_in_fmt_e b_fmt);
    return (build == JM_BUILD_SMALL) && feed_is_fp8(a_fmt) && feed_is_fp8(b_fmt);
  endfunction

  // blocks of 32 that hold a valid element
  function automatic logic [2:0] feed_blocks(logic [16:0] k_valid);
    logic [16:0] blocks;
    blocks = (k_valid + 17'(BLOCK_K - 1)) >> $clog2(BLOCK_K);
    return (blocks > 17'(BLOCKS_MAX)) ? 3'(BLOCKS_MAX) : blocks[2:0];
  endfunction

  // line-wide blocks of a transposed A pass, the first one starts at the pass offset
  function automatic logic [4:0] feed_tpose_blocks(jm_build_e build, logic fp4,
                                                   logic [FEED_OFS_W-1:0] offset, logic [9:0] rows);
    logic [11:0] span;
    int unsigned line_log2;
    line_log2 = $clog2(jm_spad_line_bytes(build)) + int'(fp4);
    span = 12'(rows) + (12'(offset) << fp4) + ((12'd1 << line_log2) - 12'd1);
    return 5'(span >> line_log2);
  endfunction

endpackage
