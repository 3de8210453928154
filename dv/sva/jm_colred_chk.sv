module jm_colred_chk
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input jm_cfg#(BUILD)::psum_t [jm_cfg#(BUILD)::COLS-1:0] array_colred_psum,
    input jm_cfg#(BUILD)::b_scale_t feed_colred_bscale,
    input jm_cfg#(BUILD)::acc_upd_t [jm_cfg#(BUILD)::COLS-1:0] colred_acc_upd
);

  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned ARRAY_LAT = COLS / 2 + 1;
  localparam int unsigned COLRED_LAT = 7;
  localparam int unsigned SCALE_GAP = ARRAY_LAT + COLS - 1;
  localparam bit LARGE = (BUILD == JM_BUILD_LARGE);
  localparam int unsigned SETTLE = COLRED_LAT + 1;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned GAP_W = $clog2(SCALE_GAP + 1);

  function automatic logic split_row(jm_cfg#(BUILD)::psum_t psum);
    return !LARGE && psum.valid && (psum.tag.a_fmt inside {FMT_E4M3, FMT_E5M2})
        && (psum.tag.b_fmt inside {FMT_E4M3, FMT_E5M2});
  endfunction

  function automatic logic int_row(jm_tag_t tag);
    return (tag.a_fmt inside {FMT_INT8, FMT_UINT8}) && (tag.b_fmt inside {FMT_INT8, FMT_UINT8});
  endfunction

  logic [SETTLE_W-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == SETTLE_W'(SETTLE));

  for (genvar col = 0; col < COLS; col++) begin : g_col
    localparam bit PAIR_HALF = !LARGE && (col >= COLS / 2);

    logic expect_valid;
    logic [COLRED_LAT-1:0] valid_q;
    jm_tag_t [COLRED_LAT-1:0] tag_q;

    // the second half of the small build's columns drops split rows
    assign expect_valid = array_colred_psum[col].valid && !(PAIR_HALF && split_row(
        array_colred_psum[col]
    ));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
        tag_q   <= '0;
      end else begin
        valid_q <= {valid_q[COLRED_LAT-2:0], expect_valid};
        tag_q   <= {tag_q[COLRED_LAT-2:0], array_colred_psum[col].tag};
      end
    end

    // fixed latency per column, tag unchanged
    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        colred_acc_upd[col].valid == valid_q[COLRED_LAT-1])
    else $error("column %0d update valid does not follow its row", col);

    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        colred_acc_upd[col].valid |-> colred_acc_upd[col].tag == tag_q[COLRED_LAT-1])
    else $error("column %0d update tag differs from its row", col);

    // kind and block count follow the formats
    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        colred_acc_upd[col].valid |-> (int_row(
        colred_acc_upd[col].tag
    ) == (colred_acc_upd[col].kind != ACC_FP32)) &&
        (colred_acc_upd[col].blocks.count inside {3'd1, 3'd2, 3'd4}))
    else $error("column %0d update kind or count is inconsistent", col);

    assert property (@(posedge clk) disable iff (!rst_n)
        !colred_acc_upd[col].valid |-> colred_acc_upd[col] == '0)
    else $error("column %0d invalid update is not zero", col);
  end

  // a B scale write waits in pending until the previous write to its bank has reached every column
  logic [1:0][GAP_W-1:0] since_write_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write;

    assign write = feed_colred_bscale.valid && (feed_colred_bscale.bank == 1'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_write_q[bank] <= GAP_W'(SCALE_GAP);
      end else if (write) begin
        since_write_q[bank] <= '0;
      end else if (since_write_q[bank] != GAP_W'(SCALE_GAP)) begin
        since_write_q[bank] <= since_write_q[bank] + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        write |-> since_write_q[bank] >= GAP_W'(SCALE_GAP - 1))
    else $error("B scale writes to bank %0d closer than %0d cycles", bank, SCALE_GAP);
  end

endmodule
