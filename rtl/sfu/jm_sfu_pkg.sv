package jm_sfu_pkg;

  import jm_pkg::*;
  import jm_sfu_table_pkg::*;

  localparam int unsigned SFU_W = 48;
  localparam int unsigned SFU_U_W = 53;
  localparam int unsigned SFU_DIV_STAGES = 30;
  localparam logic signed [SFU_W-1:0] SFU_ONE = SFU_W'(1) <<< SFU_FRACTION;

  typedef enum logic [1:0] {
    MODE_PASS   = 2'd0,
    MODE_ROTATE = 2'd1,
    MODE_VECTOR = 2'd2,
    MODE_DIVIDE = 2'd3
  } sfu_mode_e;

  // travels with every argument from decode to rounding
  typedef struct packed {
    jm_sfu_fn_e fn;
    logic [31:0] arg;
    logic tanh_small;
    logic signed [9:0] k;
    logic signed [9:0] scale;
  } sfu_tag_t;

  typedef struct packed {
    sfu_mode_e mode;
    logic signed [SFU_W-1:0] x;
    logic signed [SFU_W-1:0] y;
    logic signed [SFU_W-1:0] z;
  } sfu_vec_t;

endpackage
