module jm_cmd_queue
  import jm_pkg::*;
#(
    parameter type desc_t = jm_dma_desc_t,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned IDS = 1 << CMD_ID_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic  push_valid,
    output logic  push_ready,
    input  desc_t push_desc,

    // head entry and the dispatch decision
    output logic [CMD_ID_W-1:0] head_id,
    input  logic                head_allowed,
    input  logic [     IDS-1:0] granted,

    // descriptor register, withdrawn while a failure older than it is known
    output logic [CMD_ID_W-1:0] out_id,
    input  logic                out_allowed,

    output logic  eng_valid,
    input  logic  eng_ready,
    output desc_t eng_desc
);

  desc_t head;
  logic head_valid;
  logic head_go;
  logic out_valid_q;
  desc_t out_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEPTH+1)-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  jm_fifo #(
      .T    (desc_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_desc),
      .out_valid(head_valid),
      .out_ready(head_go),
      .out_data (head),
      .count    (count)
  );

  // the head leaves only when granted, so a waiting command holds no engine
  assign head_id = head.job.id;
  assign head_go = head_valid && head_allowed && granted[head.job.id] && !flush &&
      (!out_valid_q || (eng_valid && eng_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else if (head_go) begin
      out_valid_q <= 1'b1;
    end else if (eng_valid && eng_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_go) begin
      out_q <= head;
    end
  end

  assign out_id = out_q.job.id;
  assign eng_valid = out_valid_q && out_allowed;
  assign eng_desc = out_q;

endmodule
