module jm_dma_pair_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic first_valid,
    input  T     first_data,
    input  logic second_valid,
    input  T     second_data,
    output logic in_ready,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  T entry_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [1:0] push_count;
  logic pop;
  logic [PTR_W-1:0] wr_next;

  function automatic logic [PTR_W-1:0] step_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // room for two entries, so in_ready depends on no input
  assign in_ready = (count_q <= COUNT_W'(DEPTH - 2));
  assign out_valid = (count_q != '0);
  assign out_data = entry_q[rd_ptr_q];
  assign count = count_q;
  assign push_count = in_ready ? 2'(first_valid) + 2'(second_valid) : 2'd0;
  assign pop = out_valid && out_ready;
  assign wr_next = step_ptr(wr_ptr_q);

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_count == 2'd1) begin
        wr_ptr_q <= wr_next;
      end else if (push_count == 2'd2) begin
        wr_ptr_q <= step_ptr(wr_next);
      end
      if (pop) begin
        rd_ptr_q <= step_ptr(rd_ptr_q);
      end
      count_q <= count_q + COUNT_W'(push_count) - COUNT_W'(pop);
    end
  end

  // storage, the first valid entry goes ahead
  always_ff @(posedge clk) begin
    if (in_ready && first_valid) begin
      entry_q[wr_ptr_q] <= first_data;
    end
    if (in_ready && second_valid) begin
      entry_q[first_valid?wr_next : wr_ptr_q] <= second_data;
    end
  end

endmodule
