module jm_valid_pipe #(
    parameter int unsigned STAGES = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic            in_valid,
    output logic [STAGES:1] stage_valid
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= STAGES'({stage_valid, in_valid});
    end
  end

endmodule
