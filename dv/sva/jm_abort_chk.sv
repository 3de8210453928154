module jm_abort_chk
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic regs_abort,
    input logic aborting,

    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           2:0] m_axi_awsize,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready
);

  localparam logic [2:0] RECORD_SIZE = 3'($clog2(RECORD_BYTES));

  // response of an ABORT write, from its landing cycle to its handshake
  logic answer_q;
  logic abort_taken;

  assign abort_taken = s_axil_bvalid && s_axil_bready && (regs_abort || answer_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
    end else begin
      answer_q <= (answer_q || regs_abort) && !(s_axil_bvalid && s_axil_bready);
    end
  end

  // from the cycle after that handshake until the abort has finished
  logic stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else begin
      stopped_q <= abort_taken || (stopped_q && aborting);
    end
  end

  // bursts shown for the first time
  logic ar_held_q;
  logic aw_held_q;
  logic ar_new;
  logic aw_new;
  logic aw_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      aw_held_q <= 1'b0;
    end else begin
      ar_held_q <= m_axi_arvalid && !m_axi_arready;
      aw_held_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  // Records and signal writes share an ID, and a record is the only 8-byte write.
  assign ar_new = m_axi_arvalid && !ar_held_q;
  assign aw_new = m_axi_awvalid && !aw_held_q;
  assign aw_record = (m_axi_awid == AXI_ID_RECORD) && (m_axi_awsize == RECORD_SIZE);

  assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> !ar_new)
  else
    $error(
        "read burst id 0x%h addr 0x%h shown after the response of ABORT", m_axi_arid, m_axi_araddr
    );
  assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> !aw_new || aw_record)
  else
    $error(
        "write burst id 0x%h addr 0x%h shown after the response of ABORT", m_axi_awid, m_axi_awaddr
    );

endmodule
