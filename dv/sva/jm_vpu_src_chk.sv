module jm_vpu_src_chk #(
    parameter int unsigned STREAMS = 4,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned HOLD_COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [STREAMS-1:0]                   hold_rd,
    input logic [STREAMS-1:0]                   hold_data_valid_q,
    input logic [STREAMS-1:0]                   rsp_here,
    input logic [STREAMS-1:0][     COUNT_W-1:0] outstanding_q,
    input logic [STREAMS-1:0][            16:0] gen_line_q,
    input logic [STREAMS-1:0][HOLD_COUNT_W-1:0] hold_stored_q
);

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    // a held line is read once written and behind every scratchpad read of its stream
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        hold_rd[stream] |-> outstanding_q[stream] == '0 &&
        32'(gen_line_q[stream]) < 32'(hold_stored_q[stream]))
    else $error("held line %0d of stream %0d read early", gen_line_q[stream], stream);

    // one line per cycle into each line queue
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rsp_here[stream] && hold_data_valid_q[stream]))
    else $error("held line and scratchpad line of stream %0d in one cycle", stream);
  end

endmodule
