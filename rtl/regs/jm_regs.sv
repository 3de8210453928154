module jm_regs
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    // register slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes carry no meaning for these registers
    input  logic [            2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // command processor
    output jm_regs_cmd_t regs_cmd_ctrl,
    input  jm_cmd_regs_t cmd_regs_status,

    // issue hold of an ABORT write
    output logic regs_dma_hold,
    input  logic axi_regs_waiting,

    // activity counter
    input logic feed_regs_row_launch,

    output logic regs_top_irq
);

  typedef jm_cfg#(BUILD) cfg;

  localparam int unsigned DATA_W = AXIL_DATA_W;
  localparam int unsigned STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned COUNTER_W = 64;
  localparam int unsigned RING_LO_W = 32 - 6;
  localparam int unsigned CQ_LO_W = 32 - 3;
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - 32;
  localparam logic [AXIL_ADDR_W-1:0] SEM_SPAN = AXIL_ADDR_W'(SEM_COUNT * 4);

  localparam logic [7:0] CONFIG_ROWS = 8'(cfg::ROWS);
  localparam logic [7:0] CONFIG_COLS = 8'(cfg::COLS);
  localparam logic [7:0] CONFIG_LANES = 8'(cfg::LANES);
  localparam logic [15:0] CONFIG_SPAD_KIB = 16'(cfg::SPAD_BYTES / 1024);
  localparam logic [15:0] CONFIG_AXI_BITS = 16'(cfg::AXI_DATA_W);

  function automatic logic [DATA_W-1:0] merge_bytes(
      logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] new_value, logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] merged;
    for (int i = 0; i < STRB_W; i++) begin
      merged[i*8+:8] = strb[i] ? new_value[i*8+:8] : old_value[i*8+:8];
    end
    return merged;
  endfunction

  function automatic logic [DATA_W-1:0] byte_mask(logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < STRB_W; i++) begin
      mask[i*8+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  function automatic logic [SLOT_W-1:0] ring_mask(logic [4:0] log2_size);
    return SLOT_W'((32'd1 << log2_size) - 32'd1);
  endfunction

  // ready after reset
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // write channel capture
  logic aw_valid_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_valid_q;
  logic [DATA_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic write_fire;
  logic write_take;
  logic abort_write;
  logic abort_pending;
  logic abort_shown;
  logic issue_hold_q;

  assign s_axil_awready = open_q && !aw_valid_q && !b_valid_q;
  assign s_axil_wready = open_q && !w_valid_q && !b_valid_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign write_fire = aw_valid_q && w_valid_q;
  assign abort_write = (aw_addr_q == REG_CTRL) && w_strb_q[0] && w_data_q[CTRL_ABORT_BIT];
  assign abort_pending = write_fire && abort_write;
  assign abort_shown = issue_hold_q && !axi_regs_waiting && !cmd_regs_status.signal_queued;
  assign write_take = write_fire && (!abort_write || abort_shown);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= s_axil_awaddr;
      end else if (write_take) begin
        aw_valid_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_valid_q <= 1'b1;
        w_data_q  <= s_axil_wdata;
        w_strb_q  <= s_axil_wstrb;
      end else if (write_take) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  // register state
  logic enable_q;
  logic abort_q;
  logic clear_error_q;
  logic [RING_LO_W-1:0] ring_base_lo_q;
  logic [ADDR_HI_W-1:0] ring_base_hi_q;
  logic [4:0] ring_log2_q;
  logic [SLOT_W-1:0] tail_q;
  logic tail_we_q;
  logic head_we_q;
  logic [SLOT_W-1:0] head_wdata_q;
  logic [CQ_LO_W-1:0] cq_base_lo_q;
  logic [ADDR_HI_W-1:0] cq_base_hi_q;
  logic [INT_W-1:0] int_status_q;
  logic [INT_W-1:0] int_enable_q;
  logic sem_we_q;
  logic [SEM_IDX_W-1:0] sem_idx_q;
  logic [31:0] sem_wdata_q;
  logic [STRB_W-1:0] sem_strb_q;
  logic [SLOT_W-1:0] mask;

  assign mask = ring_mask(ring_log2_q);

  // write decode
  logic [DATA_W-1:0] merged;
  logic [INT_W-1:0] strb_bits;
  logic [DATA_W-1:0] current;
  logic sem_hit_w;
  logic [SEM_IDX_W-1:0] sem_idx_w;
  logic write_error;
  logic [AXIL_ADDR_W-1:0] sem_offset_w;

  assign sem_offset_w = aw_addr_q - REG_SEM_BASE;
  assign sem_hit_w = (aw_addr_q >= REG_SEM_BASE) && (sem_offset_w < SEM_SPAN) &&
      (aw_addr_q[1:0] == 2'b00);
  assign sem_idx_w = sem_offset_w[2+:SEM_IDX_W];
  assign strb_bits = INT_W'(byte_mask(w_strb_q));

  always_comb begin
    current = '0;
    case (aw_addr_q)
      REG_CTRL: current = {31'd0, enable_q};
      REG_RING_BASE_LO: current = {ring_base_lo_q, 6'd0};
      REG_RING_BASE_HI: current = {16'd0, ring_base_hi_q};
      REG_RING_SIZE: current = {27'd0, ring_log2_q};
      REG_RING_HEAD: current = {16'd0, cmd_regs_status.head};
      REG_RING_TAIL: current = {16'd0, tail_q};
      REG_CQ_BASE_LO: current = {cq_base_lo_q, 3'd0};
      REG_CQ_BASE_HI: current = {16'd0, cq_base_hi_q};
      REG_INT_ENABLE: current = {22'd0, int_enable_q};
      default: current = cmd_regs_status.sem[sem_idx_w];
    endcase
  end

  assign merged = merge_bytes(current, w_data_q, w_strb_q);

  always_comb begin
    write_error = 1'b0;
    case (aw_addr_q)
      REG_ID, REG_VERSION, REG_CONFIG0, REG_CONFIG1, REG_CTRL, REG_STATUS, REG_RING_TAIL,
          REG_RETIRED, REG_ERR_CAUSE, REG_ERR_INDEX, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI,
          REG_INT_STATUS, REG_INT_ENABLE, REG_CYCLES_LO, REG_CYCLES_HI, REG_ACTIVE_LO,
          REG_ACTIVE_HI:
      write_error = 1'b0;
      REG_RING_BASE_LO, REG_RING_BASE_HI, REG_CQ_BASE_LO, REG_CQ_BASE_HI: write_error = enable_q;
      REG_RING_SIZE:
      write_error = enable_q || (merged[4:0] < 5'(RING_LOG2_MIN)) ||
          (merged[4:0] > 5'(RING_LOG2_MAX)) || cmd_regs_status.busy || (merged[31:5] != '0);
      REG_RING_HEAD: write_error = enable_q || cmd_regs_status.busy;
      default: write_error = !sem_hit_w;
    endcase
  end

  // write response and register update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q      <= 1'b0;
      b_resp_q       <= AXI_RESP_OKAY;
      enable_q       <= 1'b0;
      abort_q        <= 1'b0;
      clear_error_q  <= 1'b0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_log2_q    <= 5'(RING_LOG2_MIN);
      tail_q         <= '0;
      tail_we_q      <= 1'b0;
      head_we_q      <= 1'b0;
      head_wdata_q   <= '0;
      cq_base_lo_q   <= '0;
      cq_base_hi_q   <= '0;
      int_enable_q   <= '0;
      sem_we_q       <= 1'b0;
      sem_idx_q      <= '0;
      sem_wdata_q    <= '0;
      sem_strb_q     <= '0;
    end else begin
      abort_q       <= 1'b0;
      clear_error_q <= 1'b0;
      tail_we_q     <= 1'b0;
      head_we_q     <= 1'b0;
      sem_we_q      <= 1'b0;
      if (s_axil_bvalid && s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
      if (write_take) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      if (write_take && !write_error) begin
        case (aw_addr_q)
          REG_CTRL: begin
            if (w_strb_q[0]) begin
              enable_q      <= w_data_q[CTRL_ENABLE_BIT];
              abort_q       <= w_data_q[CTRL_ABORT_BIT];
              clear_error_q <= w_data_q[CTRL_CLEAR_ERROR_BIT];
            end
          end
          REG_RING_BASE_LO: ring_base_lo_q <= merged[31:6];
          REG_RING_BASE_HI: ring_base_hi_q <= merged[ADDR_HI_W-1:0];
          // The head is masked through a head write, which also moves the fetch pointer there.
          // The write is refused while busy, so no retirement moves the head before it lands.
          REG_RING_SIZE: begin
            ring_log2_q  <= merged[4:0];
            tail_q       <= tail_q & ring_mask(merged[4:0]);
            head_we_q    <= 1'b1;
            head_wdata_q <= cmd_regs_status.head & ring_mask(merged[4:0]);
          end
          REG_RING_HEAD: begin
            head_we_q    <= 1'b1;
            head_wdata_q <= merged[SLOT_W-1:0] & mask;
          end
          REG_RING_TAIL: begin
            tail_we_q <= 1'b1;
            tail_q    <= merged[SLOT_W-1:0] & mask;
          end
          REG_CQ_BASE_LO:   cq_base_lo_q <= merged[31:3];
          REG_CQ_BASE_HI:   cq_base_hi_q <= merged[ADDR_HI_W-1:0];
          REG_INT_ENABLE:   int_enable_q <= merged[INT_W-1:0];
          default: begin
            if (sem_hit_w) begin
              sem_we_q    <= 1'b1;
              sem_idx_q   <= sem_idx_w;
              sem_wdata_q <= w_data_q;
              sem_strb_q  <= w_strb_q;
            end
          end
        endcase
      end
    end
  end

  // ABORT hold
  // An ABORT write is taken only once the hold has stopped every requester and every burst
  // granted before the hold is shown on the master, so that no new burst starts after its
  // response. The hold then lasts until the command processor has finished the abort.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_hold_q <= 1'b0;
    end else begin
      issue_hold_q <= abort_pending || (issue_hold_q && (abort_q || cmd_regs_status.aborting));
    end
  end

  assign regs_dma_hold = issue_hold_q;

  // interrupt status, a set wins over a clear in the same cycle
  logic [INT_W-1:0] int_clear;
  logic irq_q;

  assign int_clear = (write_take && (aw_addr_q == REG_INT_STATUS)) ?
      (w_data_q[INT_W-1:0] & strb_bits) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | cmd_regs_status.int_set;
      irq_q        <= |(int_status_q & int_enable_q);
    end
  end

  assign regs_top_irq = irq_q;

  // busy cycles and launched rows
  logic [COUNTER_W-1:0] cycles_q;
  logic [COUNTER_W-1:0] active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
      active_q <= '0;
    end else begin
      if (cmd_regs_status.busy) begin
        cycles_q <= cycles_q + 1'b1;
      end
      if (feed_regs_row_launch) begin
        active_q <= active_q + 1'b1;
      end
    end
  end

  // read channel
  logic r_valid_q;
  logic write_fire_q;
  logic [DATA_W-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic read_fire;
  logic [DATA_W-1:0] read_value;
  logic read_error;
  logic [AXIL_ADDR_W-1:0] sem_offset_r;
  logic [SEM_IDX_W-1:0] sem_idx_r;
  logic sem_hit_r;
  logic [31:0] cycles_hi_q;
  logic [31:0] active_hi_q;

  // A read is held off while a taken write waits or updates the registers and in the cycle
  // after, when SEM and RING_HEAD land in the command processor, so that it returns the written
  // value.
  assign s_axil_arready = open_q && !r_valid_q && !write_fire && !write_fire_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;
  assign read_fire = s_axil_arvalid && s_axil_arready;

  assign sem_offset_r = s_axil_araddr - REG_SEM_BASE;
  assign sem_hit_r = (s_axil_araddr >= REG_SEM_BASE) && (sem_offset_r < SEM_SPAN) &&
      (s_axil_araddr[1:0] == 2'b00);
  assign sem_idx_r = sem_offset_r[2+:SEM_IDX_W];

  always_comb begin
    read_value = '0;
    read_error = 1'b0;
    case (s_axil_araddr)
      REG_ID: read_value = JM_ID_VALUE;
      REG_VERSION: read_value = JM_VERSION_VALUE;
      REG_CONFIG0: read_value = {8'd0, CONFIG_LANES, CONFIG_COLS, CONFIG_ROWS};
      REG_CONFIG1: read_value = {CONFIG_AXI_BITS, CONFIG_SPAD_KIB};
      REG_CTRL: read_value = {31'd0, enable_q};
      REG_STATUS:
      read_value = {29'd0, cmd_regs_status.aborting, cmd_regs_status.halted, cmd_regs_status.busy};
      REG_RING_BASE_LO: read_value = {ring_base_lo_q, 6'd0};
      REG_RING_BASE_HI: read_value = {16'd0, ring_base_hi_q};
      REG_RING_SIZE: read_value = {27'd0, ring_log2_q};
      REG_RING_HEAD: read_value = {16'd0, cmd_regs_status.head};
      REG_RING_TAIL: read_value = {16'd0, tail_q};
      REG_CQ_BASE_LO: read_value = {cq_base_lo_q, 3'd0};
      REG_CQ_BASE_HI: read_value = {16'd0, cq_base_hi_q};
      REG_RETIRED: read_value = cmd_regs_status.retired;
      REG_ERR_CAUSE: read_value = {24'd0, cmd_regs_status.err_cause};
      REG_ERR_INDEX: read_value = {16'd0, cmd_regs_status.err_index};
      REG_ERR_ADDR_LO: read_value = cmd_regs_status.err_addr[31:0];
      REG_ERR_ADDR_HI: read_value = {16'd0, cmd_regs_status.err_addr[AXI_ADDR_W-1:32]};
      REG_INT_STATUS: read_value = {22'd0, int_status_q};
      REG_INT_ENABLE: read_value = {22'd0, int_enable_q};
      REG_CYCLES_LO: read_value = cycles_q[31:0];
      REG_CYCLES_HI: read_value = cycles_hi_q;
      REG_ACTIVE_LO: read_value = active_q[31:0];
      REG_ACTIVE_HI: read_value = active_hi_q;
      default: begin
        read_value = sem_hit_r ? cmd_regs_status.sem[sem_idx_r] : '0;
        read_error = !sem_hit_r;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q   <= 1'b0;
      write_fire_q <= 1'b0;
      r_data_q    <= '0;
      r_resp_q    <= AXI_RESP_OKAY;
      cycles_hi_q <= '0;
      active_hi_q <= '0;
    end else begin
      write_fire_q <= write_fire;
      if (s_axil_rvalid && s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
      if (read_fire) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_value;
        r_resp_q  <= read_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      if (read_fire && (s_axil_araddr == REG_CYCLES_LO)) begin
        cycles_hi_q <= cycles_q[COUNTER_W-1:32];
      end
      if (read_fire && (s_axil_araddr == REG_ACTIVE_LO)) begin
        active_hi_q <= active_q[COUNTER_W-1:32];
      end
    end
  end

  // The bytes of SEMi that a write leaves alone are taken from the value it lands on, so that a
  // signal add in the cycle before keeps them.
  logic [DATA_W-1:0] sem_wdata;

  assign sem_wdata = merge_bytes(cmd_regs_status.sem[sem_idx_q], sem_wdata_q, sem_strb_q);

  // command processor controls
  always_comb begin
    regs_cmd_ctrl.enable      = enable_q;
    regs_cmd_ctrl.abort       = abort_q;
    regs_cmd_ctrl.clear_error = clear_error_q;
    regs_cmd_ctrl.issue_hold  = issue_hold_q;
    regs_cmd_ctrl.ring_base   = {ring_base_hi_q, ring_base_lo_q, 6'd0};
    regs_cmd_ctrl.ring_log2   = ring_log2_q;
    regs_cmd_ctrl.cq_base     = {cq_base_hi_q, cq_base_lo_q, 3'd0};
    regs_cmd_ctrl.tail_we     = tail_we_q;
    regs_cmd_ctrl.tail        = tail_q;
    regs_cmd_ctrl.head_we     = head_we_q;
    regs_cmd_ctrl.head        = head_wdata_q;
    regs_cmd_ctrl.sem_we      = sem_we_q;
    regs_cmd_ctrl.sem_idx     = sem_idx_q;
    regs_cmd_ctrl.sem_wdata   = sem_wdata;
  end

endmodule
