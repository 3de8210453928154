module jm_dma_wr_buf_chk #(
    parameter int unsigned BUFFER_BEATS = 24,
    parameter int unsigned BURSTS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic fill_data,
    input logic fill_end,
    input logic beat_token,
    input logic [jm_pkg::AXI_LEN_W-1:0] beat_len,

    input logic w_send,
    input logic w_drop,
    input logic [jm_pkg::AXI_LEN_W-1:0] w_len,

    input logic [$clog2(BUFFER_BEATS+1)-1:0] beats,
    input logic [$clog2(BURSTS):0] push_ptr,
    input logic [$clog2(BURSTS):0] aw_ptr,
    input logic [$clog2(BURSTS):0] w_ptr
);

  localparam int unsigned PTR_W = $clog2(BURSTS) + 1;

  logic [31:0] partial_q;
  logic [31:0] queued_q;
  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] sent;

  // beats of the burst being filled, and of whole bursts not yet sent or dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
      queued_q  <= '0;
    end else begin
      if (fill_end) begin
        partial_q <= '0;
      end else if (fill_data) begin
        partial_q <= partial_q + 1'b1;
      end
      queued_q <= queued_q + ((fill_end && !beat_token) ? partial_q + 1'b1 : '0) -
          (w_send ? 32'd1 : '0) - (w_drop ? 32'(w_len) + 1'b1 : '0);
    end
  end

  assign used = push_ptr - w_ptr;
  assign sent = aw_ptr - w_ptr;

  // ring and queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) 32'(beats) <= BUFFER_BEATS)
  else $error("write buffer holds %0d beats", beats);

  assert property (@(posedge clk) disable iff (!rst_n) fill_data |-> 32'(beats) < BUFFER_BEATS)
  else $error("write buffer beat taken while full");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(used) <= BURSTS && sent <= used)
  else $error("write buffer queue pointers out of order");

  // every burst is whole and fits the ring, so its AW never waits for room
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_end && !beat_token |-> (partial_q == 32'(beat_len)) && (32'(beat_len) < BUFFER_BEATS))
  else $error("write burst of %0d beats for AWLEN %0d", partial_q + 1, beat_len);

  assert property (@(posedge clk) disable iff (!rst_n) fill_end && beat_token |-> partial_q == '0)
  else $error("descriptor end inside a write burst");

  // the ring holds exactly the beats of the queued bursts and of the one being filled
  assert property (@(posedge clk) disable iff (!rst_n) 32'(beats) == partial_q + queued_q)
  else $error("write buffer holds %0d beats, bursts account for %0d", beats, partial_q + queued_q);

endmodule
