module jm_seq_dma
  import jm_pkg::*;
  import jm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic stop,
    input logic [JOBS-1:0] failed,

    input  logic            store_valid,
    output logic            store_pop,
    input  jm_dma_desc_t    store_desc,
    input  jm_seq_request_t store_kind,

    input  logic         fetch_valid,
    output logic         fetch_ready,
    input  jm_dma_desc_t fetch_desc,
    input  logic         fetch_last,

    output logic         seq_dma_desc_valid,
    input  logic         seq_dma_desc_ready,
    output jm_dma_desc_t seq_dma_desc,
    input  logic         dma_seq_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  jm_done_t     dma_seq_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic            request_valid,
    output logic            dma_done,
    output jm_seq_request_t request_head,
    output logic            c_credit_return,
    output c_unit_t         c_return_units,

    output logic group_landed,
    input  logic group_consume,

    output logic [JOBS-1:0] job_busy
);

  localparam int unsigned REQUEST_DEPTH = 8;
  localparam int unsigned INFLIGHT_W = $clog2(REQUEST_DEPTH + 1);

  logic request_room;
  logic request_push;
  jm_seq_request_t request_in;
  logic offer_hold_q;
  logic offer_store_q;
  logic pick_store;
  logic store_open;
  logic fetch_open;
  logic [2:0] landed_q;
  logic [2:0] consumed_q;

  // the queue is read through its valid and ready flags only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(REQUEST_DEPTH+1)-1:0] request_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A failed job offers no new descriptor, and after any failure no prefetch is offered. A
  // descriptor already on offer stays until taken, because the DMA port must not drop it.
  assign store_open = store_valid && (!failed[store_desc.job.id] || offer_hold_q);
  assign fetch_open = !stop || offer_hold_q;

  // C stores ahead of prefetch, a descriptor on offer keeps its source until taken
  assign pick_store = offer_hold_q ? offer_store_q : store_open;
  assign seq_dma_desc_valid = (pick_store ? store_open : fetch_valid && fetch_open) && request_room
      && !abort;
  assign request_push = seq_dma_desc_valid && seq_dma_desc_ready;
  assign store_pop = request_push && pick_store;
  assign fetch_ready = request_room && seq_dma_desc_ready && !pick_store && fetch_open && !abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_hold_q  <= 1'b0;
      offer_store_q <= 1'b0;
    end else begin
      offer_hold_q  <= seq_dma_desc_valid && !seq_dma_desc_ready;
      offer_store_q <= pick_store;
    end
  end

  always_comb begin
    seq_dma_desc = pick_store ? store_desc : fetch_desc;
    request_in = '0;
    request_in.group_last = fetch_last;
    if (pick_store) begin
      request_in = store_kind;
    end
  end

  // kind of every descriptor in flight, completions return in queue order
  jm_fifo #(
      .T    (jm_seq_request_t),
      .DEPTH(REQUEST_DEPTH)
  ) u_request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (request_push),
      .in_ready (request_room),
      .in_data  (request_in),
      .out_valid(request_valid),
      .out_ready(dma_done),
      .out_data (request_head),
      .count    (request_count)
  );

  assign dma_done = dma_seq_done_valid && request_valid && !abort;
  assign c_credit_return = dma_done && request_head.store && request_head.tile_last
      && !dma_seq_done.error;
  assign c_return_units = request_head.c_units;

  // landed groups against groups started by the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q   <= '0;
      consumed_q <= '0;
    end else if (abort) begin
      landed_q   <= '0;
      consumed_q <= '0;
    end else begin
      if (dma_done && !request_head.store && request_head.group_last && !dma_seq_done.error) begin
        landed_q <= landed_q + 3'd1;
      end
      if (group_consume) begin
        consumed_q <= consumed_q + 3'd1;
      end
    end
  end

  assign group_landed = (landed_q != consumed_q);

  // descriptors of each job in the DMA, and the one on offer
  logic [JOBS-1:0][INFLIGHT_W-1:0] inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (abort) begin
      inflight_q <= '0;
    end else begin
      for (int unsigned job = 0; job < JOBS; job++) begin
        if ((request_push && (seq_dma_desc.job.id == CMD_ID_W'(job)))
            != (dma_done && (dma_seq_done.job.id == CMD_ID_W'(job)))) begin
          inflight_q[job] <= (dma_done && (dma_seq_done.job.id == CMD_ID_W'(job))) ?
              inflight_q[job] - 1'b1 : inflight_q[job] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned job = 0; job < JOBS; job++) begin
      job_busy[job] = (inflight_q[job] != '0)
          || (seq_dma_desc_valid && (seq_dma_desc.job.id == CMD_ID_W'(job)));
    end
  end

endmodule
