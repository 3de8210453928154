module jm_acc_abort_chk
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input jm_cfg#(BUILD)::row_tag_t feed_array_tag,
    input jm_cfg#(BUILD)::acc_upd_t [jm_cfg#(BUILD)::COLS-1:0] colred_acc_upd,
    input logic [ACC_HALVES-1:0] acc_seq_owned,
    input logic abort_clear
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned COLS = jm_array_dim(BUILD);
  localparam int unsigned PORT_LAT = cfg::ARRAY_LAT + COLRED_LAT;

  // rows between the array edge and the column 0 port, entry i left the edge i + 1 cycles ago
  logic [PORT_LAT-1:0] edge_valid_q;
  logic [PORT_LAT-1:0] edge_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_valid_q <= '0;
      edge_half_q  <= '0;
    end else begin
      edge_valid_q <= PORT_LAT'({edge_valid_q, feed_array_tag.valid});
      edge_half_q  <= PORT_LAT'({edge_half_q, feed_array_tag.tag.half});
    end
  end

  // rows of each half in the array or the reduction
  logic [ACC_HALVES-1:0] half_busy;

  always_comb begin
    for (int half = 0; half < ACC_HALVES; half++) begin
      half_busy[half] = feed_array_tag.valid && (feed_array_tag.tag.half == 1'(half));
      for (int i = 0; i < PORT_LAT; i++) begin
        half_busy[half] |= edge_valid_q[i] && (edge_half_q[i] == 1'(half));
      end
      for (int col = 0; col < COLS; col++) begin
        half_busy[half] |= colred_acc_upd[col].valid && (colred_acc_upd[col].tag.half == 1'(half));
      end
    end
  end

  // the abort wait counts on this latency
  assert property (@(posedge clk) disable iff (!rst_n)
      colred_acc_upd[0].valid == edge_valid_q[PORT_LAT-1])
  else
    $error(
        "column 0 update valid is %0d, the row edge %0d cycles before was %0d",
        colred_acc_upd[0].valid,
        PORT_LAT,
        edge_valid_q[PORT_LAT-1]
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      colred_acc_upd[0].valid |-> colred_acc_upd[0].tag.half == edge_half_q[PORT_LAT-1])
  else
    $error("column 0 update of half %0d left the edge as another half", colred_acc_upd[0].tag.half);

  // no row of a half left behind when an abort releases it
  for (genvar half = 0; half < ACC_HALVES; half++) begin : g_half
    assert property (@(posedge clk) disable iff (!rst_n)
        abort_clear && acc_seq_owned[half] |-> !half_busy[half])
    else $error("abort releases half %0d with a row of it in the array or reduction", half);
  end

endmodule
