module jm_ctrl_tb_engine
  import jm_pkg::*;
#(
    parameter type desc_t = jm_mm_desc_t
) (
    input logic clk,
    input logic rst_n,

    input  logic     cmd_eng_valid,
    output logic     cmd_eng_ready,
    input  desc_t    cmd_eng_desc,
    output logic     eng_cmd_done_valid,
    output jm_done_t eng_cmd_done,
    input  logic     cmd_eng_abort,
    output logic     eng_cmd_idle
);

  bit busy;
  int unsigned delay;
  jm_job_t job;
  int unsigned min_delay = 0;
  int unsigned max_delay = 60;

  assign eng_cmd_idle = !busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      cmd_eng_ready      <= 1'b0;
      eng_cmd_done_valid <= 1'b0;
    end else begin
      eng_cmd_done_valid <= 1'b0;
      if (!busy) begin
        cmd_eng_ready <= ($urandom_range(3) != 0);
        if (cmd_eng_valid && cmd_eng_ready) begin
          cmd_eng_ready <= 1'b0;
          busy  <= 1'b1;
          job   = cmd_eng_desc.job;
          delay = $urandom_range(max_delay, min_delay);
        end
      end else if (cmd_eng_abort) begin
        busy <= 1'b0;
      end else if (delay == 0) begin
        eng_cmd_done_valid <= 1'b1;
        eng_cmd_done.job   <= job;
        eng_cmd_done.error <= 1'b0;
        eng_cmd_done.cause <= CAUSE_NONE;
        eng_cmd_done.addr  <= '0;
        busy <= 1'b0;
      end else begin
        delay--;
      end
    end
  end

endmodule
