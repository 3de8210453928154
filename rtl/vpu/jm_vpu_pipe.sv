module jm_vpu_pipe #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  T in_data,
    output T out_data
);

  if (DEPTH == 0) begin : g_wire
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused   = clk ^ rst_n ^ flush;
    assign out_data = in_data;
  end else begin : g_stages
    T stage_q[DEPTH];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < DEPTH; i++) begin
          stage_q[i] <= '0;
        end
      end else if (flush) begin
        for (int i = 0; i < DEPTH; i++) begin
          stage_q[i] <= '0;
        end
      end else begin
        stage_q[0] <= in_data;
        for (int i = 1; i < DEPTH; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign out_data = stage_q[DEPTH-1];
  end

endmodule
