module jm_ctrl_tb_pp
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        cmd_vpu_pp_valid,
    output logic        cmd_vpu_pp_ready,
    input  jm_pp_desc_t cmd_vpu_pp,
    output logic        vpu_cmd_done_valid,
    output jm_done_t    vpu_cmd_done,
    input  logic        cmd_eng_abort
);

  bit busy;
  int unsigned delay;
  jm_job_t job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy = 1'b0;
      cmd_vpu_pp_ready   <= 1'b0;
      vpu_cmd_done_valid <= 1'b0;
    end else begin
      vpu_cmd_done_valid <= 1'b0;
      if (!busy) begin
        cmd_vpu_pp_ready <= ($urandom_range(3) != 0);
        if (cmd_vpu_pp_valid && cmd_vpu_pp_ready) begin
          cmd_vpu_pp_ready <= 1'b0;
          busy  = 1'b1;
          job   = cmd_vpu_pp.job;
          delay = $urandom_range(40, 0);
        end
      end else if (cmd_eng_abort) begin
        busy = 1'b0;
      end else if (delay == 0) begin
        vpu_cmd_done_valid <= 1'b1;
        vpu_cmd_done.job   <= job;
        vpu_cmd_done.error <= 1'b0;
        vpu_cmd_done.cause <= CAUSE_NONE;
        vpu_cmd_done.addr  <= '0;
        busy = 1'b0;
      end else begin
        delay--;
      end
    end
  end

endmodule
