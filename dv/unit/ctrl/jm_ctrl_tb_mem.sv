module jm_ctrl_tb_mem #(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned ADDR_W = 48,
    parameter int unsigned ID_W   = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic                arvalid,
    output logic                arready,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready
);

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned IDS = 1 << ID_W;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] resp;
    longint unsigned due;
    int unsigned beat;
  } burst_t;

  // memory image and test controls
  byte unsigned image[longint unsigned];
  longint unsigned slverr_lo = 0;
  longint unsigned slverr_hi = 0;
  longint unsigned decerr_lo = 0;
  longint unsigned decerr_hi = 0;
  int unsigned min_latency = 0;
  int unsigned max_latency = 20;
  int unsigned ready_percent = 70;
  int unsigned respond_percent = 80;
  longint unsigned cycle = 0;
  int unsigned writes_seen = 0;
  int reads_outstanding = 0;
  int writes_outstanding = 0;
  int reads_peak = 0;
  int writes_peak = 0;
  bit trace = $test$plusargs("trace");

  burst_t read_queue[IDS][$];
  burst_t aw_queue[$];
  burst_t b_queue[IDS][$];
  int unsigned w_beat = 0;

  function automatic logic [1:0] error_for(longint unsigned addr);
    if (addr >= slverr_lo && addr < slverr_hi) return 2'b10;
    if (addr >= decerr_lo && addr < decerr_hi) return 2'b11;
    return 2'b00;
  endfunction

  function automatic byte unsigned peek(longint unsigned addr);
    return image.exists(addr) ? image[addr] : 8'h00;
  endfunction

  function automatic void poke(longint unsigned addr, byte unsigned value);
    image[addr] = value;
  endfunction

  function automatic longint unsigned beat_addr(burst_t burst);
    longint unsigned bytes = longint'(1) << burst.size;
    return (burst.addr & ~(bytes - 1)) + longint'(burst.beat) * bytes;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  longint unsigned read_base;
  int pick_r;
  int pick_b;
  int candidates[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        read_queue[i].delete();
        b_queue[i].delete();
      end
      aw_queue.delete();
      w_beat  <= 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      pick_r = -1;
      pick_b = -1;
      reads_outstanding = 0;
      writes_outstanding = 0;
    end else begin
      cycle++;

      // bursts between address and last data or response
      reads_outstanding += int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes_outstanding += int'(awvalid && awready) - int'(bvalid && bready);
      if (reads_outstanding > reads_peak) reads_peak = reads_outstanding;
      if (writes_outstanding > writes_peak) writes_peak = writes_outstanding;

      // read address
      if (arvalid && arready) begin
        burst_t burst;
        burst.id   = arid;
        burst.addr = araddr;
        burst.len  = arlen;
        burst.size = arsize;
        burst.resp = error_for(araddr);
        burst.due  = cycle + $urandom_range(max_latency, min_latency);
        burst.beat = 0;
        read_queue[arid].push_back(burst);
        if (trace)
          $display("%0d AR id %0h addr %h len %0d size %0d", cycle, arid, araddr, arlen, arsize);
      end

      // read data, random ID each beat, in order within an ID
      if (rvalid && rready) begin
        read_queue[pick_r][0].beat++;
        if (read_queue[pick_r][0].beat > read_queue[pick_r][0].len) begin
          void'(read_queue[pick_r].pop_front());
        end
        rvalid <= 1'b0;
        pick_r = -1;
      end
      if (!rvalid || (rvalid && rready)) begin
        candidates.delete();
        for (int i = 0; i < IDS; i++) begin
          if (read_queue[i].size() != 0 && read_queue[i][0].due <= cycle) candidates.push_back(i);
        end
        if (candidates.size() != 0 && chance(respond_percent)) begin
          burst_t burst;
          pick_r = candidates[$urandom_range(candidates.size()-1)];
          burst  = read_queue[pick_r][0];
          rid   <= burst.id;
          rresp <= (burst.resp != 2'b00) ? burst.resp : error_for(beat_addr(burst));
          rlast <= (burst.beat == burst.len);
          read_base = beat_addr(burst) & ~longint'(STRB_W - 1);
          for (int b = 0; b < STRB_W; b++) begin
            rdata[b*8+:8] <= peek(read_base + b);
          end
          rvalid <= 1'b1;
          if (trace)
            $display(
                "%0d R id %0h beat %0d addr %h first byte %h",
                cycle,
                burst.id,
                burst.beat,
                beat_addr(
                    burst
                ),
                peek(
                    beat_addr(burst) & ~longint'(STRB_W - 1)
                )
            );
        end
      end

      // write address and data, data in address order
      if (awvalid && awready) begin
        burst_t burst;
        burst.id   = awid;
        burst.addr = awaddr;
        burst.len  = awlen;
        burst.size = awsize;
        burst.resp = error_for(awaddr);
        burst.due  = 0;
        burst.beat = 0;
        aw_queue.push_back(burst);
        if (trace)
          $display("%0d AW id %0h addr %h len %0d size %0d", cycle, awid, awaddr, awlen, awsize);
      end
      if (wvalid && wready) begin
        burst_t burst;
        if (aw_queue.size() == 0) begin
          $error("memory: W beat before its AW");
        end else begin
          longint unsigned base;
          aw_queue[0].beat = w_beat;
          burst = aw_queue[0];
          base = beat_addr(burst) & ~longint'(STRB_W - 1);
          if (burst.resp == 2'b00) begin
            for (int b = 0; b < STRB_W; b++) begin
              if (wstrb[b]) poke(base + b, wdata[b*8+:8]);
            end
          end
          if (wlast != (w_beat == burst.len)) begin
            $error("memory: WLAST mismatch at beat %0d of %0d", w_beat, burst.len);
          end
          if (wlast) begin
            burst.due = cycle + $urandom_range(max_latency, min_latency);
            b_queue[burst.id].push_back(burst);
            void'(aw_queue.pop_front());
            w_beat <= 0;
            writes_seen++;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end

      // write responses, random ID
      if (bvalid && bready) begin
        void'(b_queue[pick_b].pop_front());
        bvalid <= 1'b0;
        pick_b = -1;
      end
      if (!bvalid || (bvalid && bready)) begin
        candidates.delete();
        for (int i = 0; i < IDS; i++) begin
          if (b_queue[i].size() != 0 && b_queue[i][0].due <= cycle) candidates.push_back(i);
        end
        if (candidates.size() != 0 && chance(respond_percent)) begin
          pick_b = candidates[$urandom_range(candidates.size()-1)];
          bid <= b_queue[pick_b][0].id;
          bresp <= b_queue[pick_b][0].resp;
          bvalid <= 1'b1;
        end
      end

      arready <= chance(ready_percent);
      awready <= chance(ready_percent);
      wready  <= chance(ready_percent) && (aw_queue.size() != 0);
    end
  end

endmodule
