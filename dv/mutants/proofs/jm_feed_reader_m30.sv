module jm_feed_reader_m30
  import jm_pkg::*;
  import jm_feed_pkg::*;
#(
    parameter jm_build_e   BUILD = JM_BUILD_SMALL,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                                                        in_valid,
    input logic                      [jm_cfg#(BUILD)::LINE_ADDR_W-1:0] in_line,
    input jm_feed_meta_t                                               in_meta,
    input logic                                                        spad_req_ready,
    input logic                                                        spad_rsp_valid,
    input jm_cfg#(BUILD)::spad_rsp_t                                   spad_rsp,
    input logic                                                        out_ready
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned LAT = SPAD_RD_LAT;

  logic gold_in_ready;
  logic gate_in_ready;
  logic gold_req_valid;
  logic gate_req_valid;
  cfg::spad_req_t gold_req;
  cfg::spad_req_t gate_req;
  logic gold_out_valid;
  logic gate_out_valid;
  logic [cfg::LINE_BITS-1:0] gold_out_data;
  logic [cfg::LINE_BITS-1:0] gate_out_data;
  jm_feed_meta_t gold_out_meta;
  jm_feed_meta_t gate_out_meta;
  logic gold_idle;
  logic gate_idle;

  jm_feed_reader #(
      .BUILD(BUILD),
      .DEPTH(DEPTH)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .in_valid      (in_valid),
      .in_ready      (gold_in_ready),
      .in_line       (in_line),
      .in_meta       (in_meta),
      .spad_req_valid(gold_req_valid),
      .spad_req_ready(spad_req_ready),
      .spad_req      (gold_req),
      .spad_rsp_valid(spad_rsp_valid),
      .spad_rsp      (spad_rsp),
      .out_valid     (gold_out_valid),
      .out_ready     (out_ready),
      .out_data      (gold_out_data),
      .out_meta      (gold_out_meta),
      .idle          (gold_idle)
  );

  jm_feed_reader_mutant #(
      .BUILD(BUILD),
      .DEPTH(DEPTH)
  ) u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .in_valid      (in_valid),
      .in_ready      (gate_in_ready),
      .in_line       (in_line),
      .in_meta       (in_meta),
      .spad_req_valid(gate_req_valid),
      .spad_req_ready(spad_req_ready),
      .spad_req      (gate_req),
      .spad_rsp_valid(spad_rsp_valid),
      .spad_rsp      (spad_rsp),
      .out_valid     (gate_out_valid),
      .out_ready     (out_ready),
      .out_data      (gate_out_data),
      .out_meta      (gate_out_meta),
      .idle          (gate_idle)
  );

  logic initial_q = 1'b1;
  logic flush_q;
  logic idle_q;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
    flush_q <= flush;
    idle_q <= gold_idle;
  end

  // both sides start from reset with the same landing buffer
  always_comb begin
    if (initial_q) begin
      assume (!rst_n);
      assume (!flush);
      for (int k = 0; k < DEPTH; k++) begin
        assume (u_gold.u_land_fifo.entry_q[k] == u_gate.u_land_fifo.entry_q[k]);
      end
    end
  end

  // The command processor holds cmd_eng_abort, the flush of every reader, until the sequencer
  // reports idle, and seq_cmd_idle includes the idle of each reader.
  always_comb begin
    if (!initial_q && flush_q && !flush) begin
      assume (idle_q);
    end
  end

  always_comb begin
    assert (gold_in_ready == gate_in_ready);
    assert (gold_req_valid == gate_req_valid);
    assert (gold_req == gate_req);
    assert (gold_out_valid == gate_out_valid);
    assert (gold_out_data == gate_out_data);
    assert (gold_out_meta == gate_out_meta);
    assert (gold_idle == gate_idle);

    // every register agrees except the drop flags in flight
    assert (u_gold.req_valid_q == u_gate.req_valid_q);
    assert (u_gold.req_line_q == u_gate.req_line_q);
    assert (u_gold.req_meta_q == u_gate.req_meta_q);
    assert (u_gold.credit_q == u_gate.credit_q);
    assert (u_gold.u_land_fifo.wr_ptr_q == u_gate.u_land_fifo.wr_ptr_q);
    assert (u_gold.u_land_fifo.rd_ptr_q == u_gate.u_land_fifo.rd_ptr_q);
    assert (u_gold.u_land_fifo.count_q == u_gate.u_land_fifo.count_q);
    for (int k = 0; k < DEPTH; k++) begin
      assert (u_gold.u_land_fifo.entry_q[k] == u_gate.u_land_fifo.entry_q[k]);
    end
    for (int i = 0; i < LAT; i++) begin
      assert (u_gold.flight_q[i].valid == u_gate.flight_q[i].valid);
      assert (u_gold.flight_q[i].meta == u_gate.flight_q[i].meta);
      if (u_gate.flight_q[i].drop) begin
        assert (u_gold.flight_q[i].drop);
      end

      // a dropped read is only in flight while the flush is held, and none after an idle cycle
      if (!initial_q && u_gold.flight_q[i].valid && u_gold.flight_q[i].drop) begin
        assert (flush_q);
      end
      if (!initial_q && idle_q) begin
        assert (!u_gold.flight_q[i].valid);
      end
    end
  end

endmodule
