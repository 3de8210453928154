module jm_ctrl_tb_dma
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  logic         cmd_dma_desc_valid,
    output logic         cmd_dma_desc_ready,
    input  jm_dma_desc_t cmd_dma_desc,
    output logic         dma_cmd_done_valid,
    output jm_done_t     dma_cmd_done,
    input  logic         cmd_eng_abort,
    input  logic         regs_dma_hold,
    output logic         dma_cmd_idle,

    output logic                   dma_axi_ar_valid,
    input  logic                   dma_axi_ar_ready,
    output jm_axi_addr_t           dma_axi_ar,
    input  logic                   axi_dma_r_valid,
    output logic                   axi_dma_r_ready,
    input  jm_cfg#(BUILD)::axi_r_t axi_dma_r,
    output logic                   dma_axi_aw_valid,
    input  logic                   dma_axi_aw_ready,
    output jm_axi_addr_t           dma_axi_aw,
    output logic                   dma_axi_w_valid,
    input  logic                   dma_axi_w_ready,
    output jm_cfg#(BUILD)::axi_w_t dma_axi_w,
    input  logic                   axi_dma_b_valid,
    output logic                   axi_dma_b_ready,
    input  jm_axi_b_t              axi_dma_b
);

  localparam int unsigned STRB_W = jm_axi_data_bits(BUILD) / 8;
  localparam int unsigned BURST_BEATS_MAX = 4;

  typedef enum int {
    S_IDLE,
    S_MOVE,
    S_WAIT
  } state_e;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned beats;
  } burst_t;

  state_e state;
  jm_dma_desc_t job;
  burst_t bursts[$];
  int unsigned issued;
  int unsigned w_burst;
  int unsigned w_beat;
  int unsigned finished;
  int unsigned r_beat;
  int unsigned delay;
  bit aborted;
  bit error;
  jm_cause_e cause;
  logic [AXI_ADDR_W-1:0] error_addr;
  int unsigned min_delay = 0;
  int unsigned max_delay = 40;
  int unsigned bursts_per_job = 1;

  assign dma_cmd_idle = (state == S_IDLE);

  // bursts of a job start four beats apart and stop at their 4 KiB page
  function automatic void plan_bursts(logic [AXI_ADDR_W-1:0] mem_addr);
    logic [AXI_ADDR_W-1:0] base;
    base = mem_addr & ~AXI_ADDR_W'(STRB_W - 1);
    bursts.delete();
    for (int i = 0; i < bursts_per_job; i++) begin
      burst_t burst;
      burst.addr  = base + AXI_ADDR_W'(i * BURST_BEATS_MAX * STRB_W);
      burst.beats = 1 + $urandom_range(BURST_BEATS_MAX - 1);
      while (((burst.addr & 48'hFFF) + burst.beats * STRB_W) > 4096) burst.beats--;
      bursts.push_back(burst);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      cmd_dma_desc_ready <= 1'b0;
      dma_cmd_done_valid <= 1'b0;
      dma_axi_ar_valid <= 1'b0;
      dma_axi_aw_valid <= 1'b0;
      dma_axi_w_valid <= 1'b0;
      axi_dma_r_ready <= 1'b0;
      axi_dma_b_ready <= 1'b0;
    end else begin
      dma_cmd_done_valid <= 1'b0;
      if (cmd_eng_abort) aborted = 1'b1;
      case (state)
        S_IDLE: begin
          aborted = 1'b0;
          // no new job under the hold of an ABORT write, whose response waits for its bursts
          cmd_dma_desc_ready <= ($urandom_range(3) != 0) && !regs_dma_hold;
          if (cmd_dma_desc_valid && cmd_dma_desc_ready) begin
            cmd_dma_desc_ready <= 1'b0;
            job = cmd_dma_desc;
            plan_bursts(job.mem_addr);
            issued = 0;
            w_burst = 0;
            w_beat = 0;
            finished = 0;
            r_beat = 0;
            error = 1'b0;
            state <= S_MOVE;
            if (job.store) begin
              dma_axi_aw_valid <= 1'b1;
              dma_axi_aw.addr  <= bursts[0].addr;
              dma_axi_aw.len   <= 8'(bursts[0].beats - 1);
              dma_axi_aw.size  <= 3'($clog2(STRB_W));
              dma_axi_w_valid  <= 1'b1;
              dma_axi_w.data   <= {(STRB_W / 4) {job.job.slot, 16'hD0D0}};
              dma_axi_w.strb   <= '1;
              dma_axi_w.last   <= (bursts[0].beats == 1);
              axi_dma_b_ready  <= 1'b1;
            end else begin
              dma_axi_ar_valid <= 1'b1;
              dma_axi_ar.addr  <= bursts[0].addr;
              dma_axi_ar.len   <= 8'(bursts[0].beats - 1);
              dma_axi_ar.size  <= 3'($clog2(STRB_W));
            end
          end
        end
        S_MOVE: begin
          // addresses back to back, without waiting for data or responses
          if ((dma_axi_ar_valid && dma_axi_ar_ready) || (dma_axi_aw_valid && dma_axi_aw_ready)) begin
            issued++;
            if (issued == bursts.size()) begin
              dma_axi_ar_valid <= 1'b0;
              dma_axi_aw_valid <= 1'b0;
            end else begin
              dma_axi_ar.addr <= bursts[issued].addr;
              dma_axi_ar.len  <= 8'(bursts[issued].beats - 1);
              dma_axi_aw.addr <= bursts[issued].addr;
              dma_axi_aw.len  <= 8'(bursts[issued].beats - 1);
            end
          end

          // write data in address order
          if (dma_axi_w_valid && dma_axi_w_ready) begin
            w_beat++;
            if (w_beat == bursts[w_burst].beats) begin
              w_burst++;
              w_beat = 0;
            end
            if (w_burst == bursts.size()) dma_axi_w_valid <= 1'b0;
            else dma_axi_w.last <= (w_beat + 1 == bursts[w_burst].beats);
          end

          // write responses
          if (axi_dma_b_valid && axi_dma_b_ready) begin
            if (axi_dma_b.resp[1] && !error) begin
              error = 1'b1;
              cause = axi_dma_b.resp[0] ? CAUSE_WRITE_DECERR : CAUSE_WRITE_SLVERR;
              error_addr = bursts[finished].addr;
            end
            finished++;
          end

          // read data
          if (!job.store) axi_dma_r_ready <= ($urandom_range(3) != 0);
          if (axi_dma_r_valid && axi_dma_r_ready) begin
            if (axi_dma_r.resp[1] && !error) begin
              error = 1'b1;
              cause = axi_dma_r.resp[0] ? CAUSE_READ_DECERR : CAUSE_READ_SLVERR;
              error_addr = bursts[finished].addr + AXI_ADDR_W'(r_beat * STRB_W);
            end
            r_beat++;
            if (axi_dma_r.last) begin
              if (r_beat != bursts[finished].beats)
                $error("dma stand-in: %0d beats, expected %0d", r_beat, bursts[finished].beats);
              finished++;
              r_beat = 0;
            end
          end

          if (finished == bursts.size()) begin
            axi_dma_r_ready <= 1'b0;
            axi_dma_b_ready <= 1'b0;
            delay = $urandom_range(max_delay, min_delay);
            state <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (aborted) begin
            state <= S_IDLE;
          end else if (delay == 0) begin
            dma_cmd_done_valid <= 1'b1;
            dma_cmd_done.job <= job.job;
            dma_cmd_done.error <= error;
            dma_cmd_done.cause <= error ? cause : CAUSE_NONE;
            dma_cmd_done.addr <= error ? error_addr : '0;
            state <= S_IDLE;
          end else begin
            delay--;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

endmodule
