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

  localparam int unsigned STAGES = 4;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SUM_W = EXT_PRODUCT_W + 1;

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

  // stage handshake
  // every stage moves together while the output queue has room, so the ready seen by fetch
  // comes from flops and dispatch reaches only the queue pointers
  logic [STAGES-1:0] valid_q;
  logic [QUEUE_COUNT_W-1:0] count_q;
  logic write_q;
  logic read_q;
  logic advance;
  logic push;
  logic pop;

  assign advance = (count_q != QUEUE_COUNT_W'(QUEUE_DEPTH)) || !valid_q[STAGES-1];
  assign push = advance && valid_q[STAGES-1];
  assign pop = out_valid && out_ready;
  assign in_ready = advance;
  assign out_valid = (count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
      write_q <= 1'b0;
      read_q  <= 1'b0;
    end else if (flush) begin
      valid_q <= '0;
      count_q <= '0;
      write_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      if (advance) begin
        valid_q <= {valid_q[STAGES-2:0], in_valid};
      end
      if (push) begin
        write_q <= !write_q;
      end
      if (pop) begin
        read_q <= !read_q;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // stage 1, field checks
  jm_dec_fields_t s1_next;

  jm_cmd_decode_fields #(
      .BUILD(BUILD)
  ) u_fields (
      .in_cmd(in_cmd),
      .fields(s1_next)
  );

  // stage 1 register
  jm_dec_fields_t s1_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_q <= s1_next;
    end
  end

  // stage 2, products and stride checks
  product_t [EXTENT_UNITS-1:0] s2_q;
  jm_dec_carry_t s2_carry_q;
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
    if (advance && valid_q[0]) begin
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
  jm_dec_carry_t s3_carry_q;

  always_ff @(posedge clk) begin
    if (advance && valid_q[1]) begin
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
  jm_extent_end_t [EXTENT_UNITS-1:0] s4_q;
  jm_dec_carry_t s4_carry_q;

  always_ff @(posedge clk) begin
    if (advance && valid_q[2]) begin
      s4_carry_q <= s3_carry_q;
      for (int u = 0; u < EXTENT_UNITS; u++) begin
        s4_q[u].used <= s3_q[u].used;
        s4_q[u].in_memory <= s3_q[u].in_memory;
        s4_q[u].extent_end <= EXT_END_W'(s3_q[u].sum_a) + EXT_END_W'(s3_q[u].sum_b);
      end
    end
  end

  // stage 5, limits and the decoded command
  jm_cmd_dec_t decoded;

  jm_cmd_decode_output #(
      .BUILD(BUILD)
  ) u_output (
      .carry  (s4_carry_q),
      .extent (s4_q),
      .out_cmd(decoded)
  );

  // output queue of two entries
  jm_cmd_dec_t queue_q[QUEUE_DEPTH];

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[write_q] <= decoded;
    end
  end

  assign out_cmd = queue_q[read_q];

endmodule
