module jm_dma_agen
  import jm_pkg::*;
  import jm_dma_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE,
    parameter int unsigned BURST_BYTES = AXI_BURST_MAX_BYTES
) (
    input logic clk,
    input logic rst_n,

    input  logic                         job_valid,
    output logic                         job_ready,
    input  jm_dma_desc_t                 job,
    input  logic         [DMA_SEQ_W-1:0] job_seq,

    input logic                    abort,
    input logic                    fail_valid,
    input logic    [DMA_SEQ_W-1:0] fail_seq,
    input logic                    drop_valid,
    input jm_job_t                 drop_job,

    output logic                       burst_valid,
    input  logic                       burst_ready,
    output jm_dma_cfg#(BUILD)::burst_t burst,
    output logic                       burst_drop,

    output logic busy
);

  typedef jm_dma_cfg#(BUILD) dcfg;
  typedef dcfg::burst_t burst_t;

  localparam int unsigned BUS_OFS_W = dcfg::BUS_OFS_W;
  localparam int unsigned LINE_OFS_W = dcfg::LINE_OFS_W;
  localparam int unsigned LINE_ADDR_W = dcfg::LINE_ADDR_W;
  localparam int unsigned SPAD_AW = dcfg::SPAD_AW;
  localparam int unsigned BOUND_W = $clog2(BURST_BYTES);
  localparam int unsigned BEAT_IDX_W = BOUND_W - BUS_OFS_W;
  localparam int unsigned ROW_W = SPAD_ADDR_W + 1;

  // descriptor constants
  logic busy_q;
  logic empty_q;
  logic [DMA_SEQ_W-1:0] seq_q;
  jm_job_t job_q;
  logic [ROW_W-1:0] row_bytes_q;
  logic [ROW_W-1:0] row_last_ofs_q;
  logic [15:0] count1_last_q;
  logic [15:0] count2_last_q;
  logic [AXI_ADDR_W-1:0] mem_stride1_q;
  logic [AXI_ADDR_W-1:0] mem_stride2_q;
  logic [SPAD_AW-1:0] spad_stride1_q;
  logic [SPAD_AW-1:0] spad_stride2_q;

  // row and plane walk
  logic [15:0] index1_q;
  logic [15:0] index2_q;
  logic [AXI_ADDR_W-1:0] row_mem_q;
  logic [AXI_ADDR_W-1:0] plane_mem_q;
  logic [SPAD_AW-1:0] row_spad_q;
  logic [SPAD_AW-1:0] plane_spad_q;

  // burst walk within a row
  logic [AXI_ADDR_W-1:0] cursor_q;
  logic [ROW_W-1:0] remain_q;
  logic [ROW_W-1:0] remain_last_q;
  logic [SPAD_AW-1:0] spad_pos_q;
  logic row_first_q;
  logic [LINE_ADDR_W-1:0] prev_line_q;

  logic out_valid_q;
  burst_t out_q;
  jm_job_t out_job_q;

  logic out_load;
  logic step;
  logic stop;
  logic finish;
  logic desc_accept;
  logic [BOUND_W-1:0] cursor_low;
  logic [BOUND_W-1:0] bound_last;
  logic [BOUND_W:0] to_bound;
  logic row_done;
  logic [BOUND_W-1:0] end_low;
  logic [BEAT_IDX_W-1:0] end_beat;
  logic [BEAT_IDX_W-1:0] len_beats;
  logic [BUS_OFS_W-1:0] first_byte;
  logic [SPAD_AW-1:0] end_pos_row;
  logic [SPAD_AW-1:0] end_pos_bound;
  logic [LINE_ADDR_W-1:0] end_line;
  logic last_row1;
  logic last_row2;
  logic [AXI_ADDR_W-1:0] next_row_mem;
  logic [AXI_ADDR_W-1:0] next_plane_mem;
  logic [SPAD_AW-1:0] next_row_spad;
  logic [SPAD_AW-1:0] next_plane_spad;
  burst_t next_burst;

  assign out_load = !out_valid_q || burst_ready;
  assign stop = empty_q || abort || (fail_valid && (fail_seq == seq_q))
      || (drop_valid && (job_q == drop_job));
  assign step = busy_q && out_load;
  assign finish = stop || (row_done && last_row1 && last_row2);
  assign job_ready = !busy_q || (step && finish);
  assign desc_accept = job_valid && job_ready;
  assign busy = busy_q || out_valid_q;

  // burst split at the boundary
  assign cursor_low = cursor_q[BOUND_W-1:0];
  assign to_bound = (BOUND_W + 1)'(BURST_BYTES) - {1'b0, cursor_low};
  assign row_done = (remain_q <= ROW_W'(to_bound));
  assign end_low = cursor_low + remain_last_q[BOUND_W-1:0];
  assign end_beat = row_done ? end_low[BOUND_W-1:BUS_OFS_W] : '1;
  assign len_beats = end_beat - cursor_low[BOUND_W-1:BUS_OFS_W];
  assign first_byte = cursor_q[BUS_OFS_W-1:0];

  // last valid scratchpad byte of the burst, both candidates in parallel
  assign end_pos_row = spad_pos_q + remain_last_q[SPAD_AW-1:0];
  assign bound_last = ~cursor_low;
  assign end_pos_bound = spad_pos_q + SPAD_AW'(bound_last);
  assign end_line = row_done ? end_pos_row[SPAD_AW-1:LINE_OFS_W] :
      end_pos_bound[SPAD_AW-1:LINE_OFS_W];

  assign last_row1 = (index1_q == count1_last_q);
  assign last_row2 = (index2_q == count2_last_q);

  // next row and plane addresses
  assign next_row_mem = row_mem_q + mem_stride1_q;
  assign next_plane_mem = plane_mem_q + mem_stride2_q;
  assign next_row_spad = row_spad_q + spad_stride1_q;
  assign next_plane_spad = plane_spad_q + spad_stride2_q;

  always_comb begin
    next_burst = '0;
    if (stop) begin
      next_burst.marker = 1'b1;
      next_burst.desc_end = 1'b1;
      next_burst.seq = seq_q;
    end else begin
      next_burst.desc_end = row_done && last_row1 && last_row2;
      next_burst.seq = seq_q;
      next_burst.addr = {cursor_q[AXI_ADDR_W-1:BUS_OFS_W], BUS_OFS_W'(0)};
      next_burst.len = AXI_LEN_W'(len_beats);
      next_burst.position = spad_pos_q - SPAD_AW'(first_byte);
      next_burst.row_first = row_first_q;
      next_burst.row_last = row_done;
      next_burst.first_byte = first_byte;
      next_burst.last_byte = end_low[BUS_OFS_W-1:0];
      next_burst.lines_none = !row_first_q && (end_line == prev_line_q);
      next_burst.line_first = row_first_q ? spad_pos_q[SPAD_AW-1:LINE_OFS_W] : prev_line_q + 1'b1;
      next_burst.line_last = end_line;
    end
  end

  // descriptor state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      empty_q <= 1'b0;
      seq_q <= '0;
      job_q <= '0;
      row_bytes_q <= '0;
      row_last_ofs_q <= '0;
      count1_last_q <= '0;
      count2_last_q <= '0;
      mem_stride1_q <= '0;
      mem_stride2_q <= '0;
      spad_stride1_q <= '0;
      spad_stride2_q <= '0;
    end else if (desc_accept) begin
      busy_q <= 1'b1;
      empty_q <= (job.count1 == '0) || (job.count2 == '0) || (job.row_bytes == '0);
      seq_q <= job_seq;
      job_q <= job.job;
      row_bytes_q <= job.row_bytes;
      row_last_ofs_q <= job.row_bytes - 1'b1;
      count1_last_q <= job.count1 - 1'b1;
      count2_last_q <= job.count2 - 1'b1;
      mem_stride1_q <= AXI_ADDR_W'(job.mem_stride1);
      mem_stride2_q <= AXI_ADDR_W'(job.mem_stride2);
      spad_stride1_q <= job.spad_stride1[SPAD_AW-1:0];
      spad_stride2_q <= job.spad_stride2[SPAD_AW-1:0];
    end else if (step && finish) begin
      busy_q <= 1'b0;
    end
  end

  // row, plane and burst walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index1_q <= '0;
      index2_q <= '0;
      row_mem_q <= '0;
      plane_mem_q <= '0;
      row_spad_q <= '0;
      plane_spad_q <= '0;
      cursor_q <= '0;
      remain_q <= '0;
      remain_last_q <= '0;
      spad_pos_q <= '0;
      row_first_q <= 1'b0;
      prev_line_q <= '0;
    end else if (desc_accept) begin
      index1_q <= '0;
      index2_q <= '0;
      row_mem_q <= job.mem_addr;
      plane_mem_q <= job.mem_addr;
      row_spad_q <= job.spad_addr[SPAD_AW-1:0];
      plane_spad_q <= job.spad_addr[SPAD_AW-1:0];
      cursor_q <= job.mem_addr;
      remain_q <= job.row_bytes;
      remain_last_q <= job.row_bytes - 1'b1;
      spad_pos_q <= job.spad_addr[SPAD_AW-1:0];
      row_first_q <= 1'b1;
    end else if (step && !stop) begin
      if (!row_done) begin
        cursor_q <= {cursor_q[AXI_ADDR_W-1:BOUND_W] + 1'b1, BOUND_W'(0)};
        remain_q <= remain_q - ROW_W'(to_bound);
        remain_last_q <= remain_last_q - ROW_W'(to_bound);
        spad_pos_q <= spad_pos_q + SPAD_AW'(to_bound);
        row_first_q <= 1'b0;
        prev_line_q <= end_line;
      end else begin
        remain_q <= row_bytes_q;
        remain_last_q <= row_last_ofs_q;
        row_first_q <= 1'b1;
        if (!last_row1) begin
          index1_q   <= index1_q + 1'b1;
          row_mem_q  <= next_row_mem;
          row_spad_q <= next_row_spad;
          cursor_q   <= next_row_mem;
          spad_pos_q <= next_row_spad;
        end else if (!last_row2) begin
          index1_q <= '0;
          index2_q <= index2_q + 1'b1;
          row_mem_q <= next_plane_mem;
          plane_mem_q <= next_plane_mem;
          row_spad_q <= next_plane_spad;
          plane_spad_q <= next_plane_spad;
          cursor_q <= next_plane_mem;
          spad_pos_q <= next_plane_spad;
        end
      end
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      out_job_q <= '0;
    end else if (out_load) begin
      out_valid_q <= step;
      if (step) begin
        out_q <= next_burst;
        out_job_q <= job_q;
      end
    end
  end

  assign burst_valid = out_valid_q;
  assign burst = out_q;
  assign burst_drop = drop_valid && (out_job_q == drop_job);

  /* verilator lint_off UNUSEDSIGNAL */
  // direction stays with the engine
  logic unused_job;
  assign unused_job = ^{job.store, end_pos_row[LINE_OFS_W-1:0], end_pos_bound[LINE_OFS_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
