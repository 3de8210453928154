module jm_vpu_pair (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic        in_valid,
    input logic        in_max,
    input logic        in_last,
    input logic        in_row_last,
    input logic [31:0] in_value,

    output logic        out_valid,
    output logic        out_max,
    output logic        out_last,
    output logic        out_row_last,
    output logic [31:0] out_value
);

  localparam int unsigned COMBINE_LAT = 5;
  localparam logic [31:0] SUM_FILL = 32'h8000_0000;
  localparam logic [31:0] MAX_FILL = 32'hFF80_0000;

  logic pending_q;
  logic [31:0] left_q;
  logic issue;
  logic [31:0] left;
  logic [31:0] right;
  logic last_late;
  logic max_late;
  logic valid_late;
  /* verilator lint_off UNUSEDSIGNAL */
  // the flushed tag pipe gives the valid
  logic combine_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // a last item without a partner meets the fill of its missing subtree
  assign issue = in_valid && (pending_q || in_last);
  assign left  = pending_q ? left_q : in_value;
  assign right = pending_q ? in_value : (in_max ? MAX_FILL : SUM_FILL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (flush) begin
      pending_q <= 1'b0;
    end else if (in_valid) begin
      pending_q <= !pending_q && !in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !pending_q) begin
      left_q <= in_value;
    end
  end

  jm_vpu_combine u_combine (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_max   (in_max),
      .in_a     (left),
      .in_b     (right),
      .out_valid(combine_valid),
      .out_value(out_value)
  );

  jm_vpu_pipe #(
      .T    (logic [3:0]),
      .DEPTH(COMBINE_LAT)
  ) u_tag_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_data ({issue, in_max, in_last, in_row_last}),
      .out_data({valid_late, max_late, last_late, out_row_last})
  );

  assign out_valid = valid_late;
  assign out_max   = max_late;
  assign out_last  = last_late;

endmodule
