package jm_array_pkg;

  import jm_pkg::*;

  // activation element held in a PE, moving right
  typedef struct packed {
    logic valid;
    logic bank;
    logic split;
    jm_in_fmt_e a_fmt;
    logic [7:0] data;
  } jm_pe_act_t;

  // 8-bit operand as sign, significand and shift above the format's smallest exponent
  typedef struct packed {
    logic sign;
    logic [7:0] sig;
    logic [4:0] shift;
    logic nan;
    logic infinite;
  } jm_pe_operand_t;

  // one E2M1 nibble
  typedef struct packed {
    logic sign;
    logic [1:0] sig;
    logic [1:0] shift;
  } jm_pe_fp4_t;

  function automatic logic is_fp8(jm_in_fmt_e fmt);
    return (fmt == FMT_E4M3) || (fmt == FMT_E5M2);
  endfunction

  function automatic logic is_int8(jm_in_fmt_e fmt);
    return (fmt == FMT_INT8) || (fmt == FMT_UINT8);
  endfunction

endpackage
