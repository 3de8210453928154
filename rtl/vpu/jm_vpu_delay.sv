module jm_vpu_delay #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1
) (
    input logic clk,

    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (DEPTH == 0) begin : g_wire
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused   = clk;
    assign out_data = in_data;
  end else begin : g_stages
    logic [WIDTH-1:0] stage_q[DEPTH];

    always_ff @(posedge clk) begin
      stage_q[0] <= in_data;
      for (int i = 1; i < DEPTH; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end

    assign out_data = stage_q[DEPTH-1];
  end

endmodule
