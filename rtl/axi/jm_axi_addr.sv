module jm_axi_addr
  import jm_pkg::*;
#(
    parameter logic [AXI_ID_W-1:0] CMD_ID = AXI_ID_FETCH,
    parameter logic [AXI_ID_W-1:0] DMA_ID = AXI_ID_DMA_READ
) (
    input logic clk,
    input logic rst_n,

    input  logic room,
    output logic grant,
    output logic grant_dma,
    output logic queued,

    input  logic         cmd_valid,
    output logic         cmd_ready,
    input  jm_axi_addr_t cmd_request,

    input  logic         dma_valid,
    output logic         dma_ready,
    input  jm_axi_addr_t dma_request,

    output logic [  AXI_ID_W-1:0] m_id,
    output logic [AXI_ADDR_W-1:0] m_addr,
    output logic [ AXI_LEN_W-1:0] m_len,
    output logic [           2:0] m_size,
    output logic [           1:0] m_burst,
    output logic [           3:0] m_cache,
    output logic [           2:0] m_prot,
    output logic                  m_valid,
    input  logic                  m_ready
);

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    jm_axi_addr_t request;
  } addr_beat_t;

  logic slice_ready;
  addr_beat_t slice_data;
  addr_beat_t slice_out;
  logic last_dma_q;
  logic open;

  // alternate when both requesters wait
  assign open = room && slice_ready;
  assign grant_dma = dma_valid && (!cmd_valid || !last_dma_q);
  assign grant = open && (cmd_valid || dma_valid);
  assign cmd_ready = open && !grant_dma;
  assign dma_ready = open && grant_dma;

  always_comb begin
    slice_data.id = grant_dma ? DMA_ID : CMD_ID;
    slice_data.request = grant_dma ? dma_request : cmd_request;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_dma_q <= 1'b0;
    end else if (grant) begin
      last_dma_q <= grant_dma;
    end
  end

  jm_axi_slice #(
      .T(addr_beat_t)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant),
      .in_ready (slice_ready),
      .in_data  (slice_data),
      .out_valid(m_valid),
      .out_ready(m_ready),
      .out_data (slice_out)
  );

  // a granted request waits in the skid register behind the one shown
  assign queued = !slice_ready;

  assign m_id = slice_out.id;
  assign m_addr = slice_out.request.addr;
  assign m_len = slice_out.request.len;
  assign m_size = slice_out.request.size;
  assign m_burst = AXI_BURST_INCR;
  assign m_cache = AXI_CACHE_MODIFIABLE;
  assign m_prot = 3'b000;

endmodule
