module jm_spad_age
  import jm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic port_age_valid,
    input  logic port_age_accept,
    output logic age_arb_urgent
);

  localparam int unsigned WAIT_W = $clog2(SPAD_WAIT_BOUND + 1);

  logic [WAIT_W-1:0] wait_q;

  // refused cycles of the held request, saturating once urgent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!port_age_valid || port_age_accept) begin
      wait_q <= '0;
    end else if (!age_arb_urgent) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign age_arb_urgent = (wait_q == WAIT_W'(SPAD_WAIT_BOUND));

endmodule
