module jm_release_feed_port #(
    parameter  int unsigned LINE_ADDR_W = 14,
    parameter  int unsigned PASS_SLOT_W = 2,
    localparam int unsigned ITEMS       = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // walker and its two-entry request queue
    input logic [PASS_SLOT_W-1:0] walk_slot,
    input logic                   advance,
    input logic [            1:0] queue_count,
    input logic                   queue_wr,
    input logic                   queue_rd,
    input logic [LINE_ADDR_W-1:0] queue_line0,
    input logic [LINE_ADDR_W-1:0] queue_line1,

    // reader request register
    input logic                   reader_take,
    input logic                   reader_valid,
    input logic [LINE_ADDR_W-1:0] reader_line,

    output logic [ITEMS-1:0]                  item_valid,
    output logic [ITEMS-1:0][LINE_ADDR_W-1:0] item_line,
    output logic [ITEMS-1:0][PASS_SLOT_W-1:0] item_slot
);

  // pass slot of every queued request, written on every advance like the queue itself
  logic [1:0][PASS_SLOT_W-1:0] queue_slot_q;
  logic [PASS_SLOT_W-1:0] reader_slot_q;
  logic [1:0][LINE_ADDR_W-1:0] queue_line;

  assign queue_line = {queue_line1, queue_line0};

  always_ff @(posedge clk) begin
    if (advance) begin
      queue_slot_q[queue_wr] <= walk_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_slot_q <= '0;
    end else if (reader_take && !flush) begin
      reader_slot_q <= (queue_count == '0) ? walk_slot : queue_slot_q[queue_rd];
    end
  end

  // queue head, the entry behind it, the reader register
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      item_valid[i] = (int'(queue_count) > i);
      item_line[i]  = queue_line[queue_rd^1'(i)];
      item_slot[i]  = queue_slot_q[queue_rd^1'(i)];
    end
    item_valid[2] = reader_valid;
    item_line[2]  = reader_line;
    item_slot[2]  = reader_slot_q;
  end

endmodule
