module jm_feed
  import jm_pkg::*;
#(
    parameter jm_build_e BUILD = JM_BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_eng_abort,

    input  logic     seq_feed_pass_valid,
    output logic     seq_feed_pass_ready,
    input  jm_pass_t seq_feed_pass,
    output logic     feed_seq_idle,

    output logic                      feed_spad_act_valid,
    input  logic                      spad_feed_act_ready,
    output jm_cfg#(BUILD)::spad_req_t feed_spad_act,
    input  logic                      spad_feed_act_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_feed_act,

    output logic                      feed_spad_wt_valid,
    input  logic                      spad_feed_wt_ready,
    output jm_cfg#(BUILD)::spad_req_t feed_spad_wt,
    input  logic                      spad_feed_wt_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_feed_wt,

    output logic                      feed_spad_scale_valid,
    input  logic                      spad_feed_scale_ready,
    output jm_cfg#(BUILD)::spad_req_t feed_spad_scale,
    input  logic                      spad_feed_scale_valid,
    input  jm_cfg#(BUILD)::spad_rsp_t spad_feed_scale,

    output jm_cfg#(BUILD)::act_elem_t [jm_cfg#(BUILD)::ROWS-1:0] feed_array_act,
    output jm_cfg#(BUILD)::row_tag_t                             feed_array_tag,
    output jm_cfg#(BUILD)::wt_row_t                              feed_array_wt,
    output jm_cfg#(BUILD)::b_scale_t                             feed_colred_bscale,
    output logic                                                 feed_regs_row_launch
);

  typedef jm_cfg#(BUILD) cfg;
  localparam int unsigned ROWS = cfg::ROWS;
  localparam int unsigned COLS = cfg::COLS;
  localparam int unsigned ROW_IDX_W = cfg::ROW_IDX_W;
  localparam int unsigned PASS_DEPTH = 4;
  localparam int unsigned PASS_IDX_W = $clog2(PASS_DEPTH);
  localparam int unsigned PTR_W = PASS_IDX_W + 1;
  localparam int unsigned ACT_DEPTH = 8;
  localparam int unsigned WT_DEPTH = 8;
  localparam int unsigned WT_BANKS = 2;
  localparam int unsigned DIM_W = 17;

  // Bytes per row at INT8 (R equals C). Taken from the build function because
  // the simulator rejects a class parameter passed on to an instance.
  localparam int unsigned ROW_BYTES = jm_array_dim(BUILD);

  typedef cfg::act_row_t act_row_t;
  typedef cfg::wt_row_t wt_row_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // queued pass with its weight bank
  typedef struct packed {
    logic     bank;
    jm_pass_t pass;
  } pass_entry_t;

  pass_entry_t                      pass_table_q  [PASS_DEPTH];
  ptr_t                             wr_ptr_q;
  ptr_t                             wt_rd_ptr_q;
  ptr_t                             wt_wr_ptr_q;
  ptr_t                             act_rd_ptr_q;
  ptr_t                             launch_ptr_q;
  logic                             bank_next_q;
  logic        [ WT_BANKS-1:0]      bank_loaded_q;
  logic        [ROW_IDX_W-1:0]      wt_row_q;
  wt_row_t                          wt_q;

  logic                             pass_push;
  // each agent reads only its own fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  pass_entry_t                      wt_rd_entry;
  pass_entry_t                      wt_wr_entry;
  pass_entry_t                      act_rd_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  pass_entry_t                      launch_entry;
  logic                             wt_rd_done;
  logic                             act_rd_done;
  logic                             launch_done;
  logic                             wt_rd_idle;
  logic                             act_rd_idle;

  logic                             wt_line_valid;
  logic                             wt_line_pop;
  logic        [     COLS-1:0][7:0] wt_line;
  logic                             wt_have;
  logic                             wt_row_live;
  logic                             wt_go;
  logic                             wt_pass_end;
  logic        [     COLS-1:0]      n_mask;
  wt_row_t                          wt_next;

  logic                             act_row_valid;
  logic                             act_row_pop;
  logic        [     ROWS-1:0][7:0] act_row;
  act_row_t                         launch_row;

  // pass queue
  assign seq_feed_pass_ready = (ptr_t'(wr_ptr_q - launch_ptr_q) != ptr_t'(PASS_DEPTH))
      && !cmd_eng_abort;
  assign pass_push = seq_feed_pass_valid && seq_feed_pass_ready;

  always_ff @(posedge clk) begin
    if (pass_push) begin
      pass_table_q[wr_ptr_q[PASS_IDX_W-1:0]] <= '{bank: bank_next_q, pass: seq_feed_pass};
    end
  end

  assign wt_rd_entry  = pass_table_q[wt_rd_ptr_q[PASS_IDX_W-1:0]];
  assign wt_wr_entry  = pass_table_q[wt_wr_ptr_q[PASS_IDX_W-1:0]];
  assign act_rd_entry = pass_table_q[act_rd_ptr_q[PASS_IDX_W-1:0]];
  assign launch_entry = pass_table_q[launch_ptr_q[PASS_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      wt_rd_ptr_q <= '0;
      wt_wr_ptr_q <= '0;
      act_rd_ptr_q <= '0;
      launch_ptr_q <= '0;
    end else if (cmd_eng_abort) begin
      wr_ptr_q <= '0;
      wt_rd_ptr_q <= '0;
      wt_wr_ptr_q <= '0;
      act_rd_ptr_q <= '0;
      launch_ptr_q <= '0;
    end else begin
      if (pass_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (wt_rd_done) begin
        wt_rd_ptr_q <= wt_rd_ptr_q + 1'b1;
      end
      if (wt_go && wt_pass_end) begin
        wt_wr_ptr_q <= wt_wr_ptr_q + 1'b1;
      end
      if (act_rd_done) begin
        act_rd_ptr_q <= act_rd_ptr_q + 1'b1;
      end
      if (launch_done) begin
        launch_ptr_q <= launch_ptr_q + 1'b1;
      end
    end
  end

  // weight banks alternate pass by pass and survive an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_next_q <= 1'b0;
    end else if (pass_push) begin
      bank_next_q <= !bank_next_q;
    end
  end

  // weight lines
  jm_feed_reader #(
      .BUILD(BUILD),
      .BYTES(ROW_BYTES),
      .DEPTH(WT_DEPTH)
  ) u_wt_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (cmd_eng_abort),
      .pass_valid    (wt_rd_ptr_q != wr_ptr_q),
      .pass_addr     (wt_rd_entry.pass.b_addr),
      .pass_stride   (wt_rd_entry.pass.b_stride),
      .pass_lines    (wt_rd_entry.pass.k_valid),
      .pass_done     (wt_rd_done),
      .spad_req_valid(feed_spad_wt_valid),
      .spad_req_ready(spad_feed_wt_ready),
      .spad_req      (feed_spad_wt),
      .spad_rsp_valid(spad_feed_wt_valid),
      .spad_rsp      (spad_feed_wt),
      .out_valid     (wt_line_valid),
      .out_ready     (wt_line_pop),
      .out_data      (wt_line),
      .idle          (wt_rd_idle)
  );

  // activation rows
  jm_feed_reader #(
      .BUILD(BUILD),
      .BYTES(ROW_BYTES),
      .DEPTH(ACT_DEPTH)
  ) u_act_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (cmd_eng_abort),
      .pass_valid    (act_rd_ptr_q != wr_ptr_q),
      .pass_addr     (act_rd_entry.pass.a_addr),
      .pass_stride   (act_rd_entry.pass.a_stride),
      .pass_lines    (DIM_W'(act_rd_entry.pass.rows)),
      .pass_done     (act_rd_done),
      .spad_req_valid(feed_spad_act_valid),
      .spad_req_ready(spad_feed_act_ready),
      .spad_req      (feed_spad_act),
      .spad_rsp_valid(spad_feed_act_valid),
      .spad_rsp      (spad_feed_act),
      .out_valid     (act_row_valid),
      .out_ready     (act_row_pop),
      .out_data      (act_row),
      .idle          (act_rd_idle)
  );

  // weight writes, R rows per pass into the bank left idle by the launcher
  assign wt_row_live = (DIM_W'(wt_row_q) < wt_wr_entry.pass.k_valid);
  assign wt_have = !wt_row_live || wt_line_valid;
  assign wt_go = (wt_wr_ptr_q != wr_ptr_q) && !bank_loaded_q[wt_wr_entry.bank] && wt_have
      && !cmd_eng_abort;
  assign wt_line_pop = wt_go && wt_row_live;
  assign wt_pass_end = (wt_row_q == ROW_IDX_W'(ROWS - 1));

  always_comb begin
    for (int n = 0; n < COLS; n++) begin
      n_mask[n] = (DIM_W'(n) < wt_wr_entry.pass.n_valid);
    end
  end

  always_comb begin
    wt_next = '0;
    if (wt_go) begin
      wt_next.valid = 1'b1;
      wt_next.bank  = wt_wr_entry.bank;
      wt_next.row   = wt_row_q;
      wt_next.b_fmt = wt_wr_entry.pass.b_fmt;
      for (int n = 0; n < COLS; n++) begin
        wt_next.data[n] = (wt_row_live && n_mask[n]) ? wt_line[n] : 8'h00;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_q <= '0;
    end else begin
      wt_q <= wt_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_row_q <= '0;
    end else if (cmd_eng_abort) begin
      wt_row_q <= '0;
    end else if (wt_go) begin
      wt_row_q <= wt_pass_end ? '0 : wt_row_q + 1'b1;
    end
  end

  // a bank is loaded from its last weight write until its last row is launched
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_loaded_q <= '0;
    end else if (cmd_eng_abort) begin
      bank_loaded_q <= '0;
    end else begin
      for (int b = 0; b < WT_BANKS; b++) begin
        if (wt_go && wt_pass_end && (wt_wr_entry.bank == b[0])) begin
          bank_loaded_q[b] <= 1'b1;
        end else if (launch_done && (launch_entry.bank == b[0])) begin
          bank_loaded_q[b] <= 1'b0;
        end
      end
    end
  end

  assign feed_array_wt = wt_q;

  // launch decision
  jm_feed_launch #(
      .BUILD(BUILD)
  ) u_launch (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (cmd_eng_abort),
      .pass_valid (launch_ptr_q != wr_ptr_q),
      .pass_bank  (launch_entry.bank),
      .pass_loaded(bank_loaded_q[launch_entry.bank]),
      .pass       (launch_entry.pass),
      .pass_done  (launch_done),
      .row_valid  (act_row_valid),
      .row_pop    (act_row_pop),
      .row_data   (act_row),
      .launch_row (launch_row)
  );

  // skew
  jm_feed_skew #(
      .BUILD(BUILD)
  ) u_skew (
      .clk           (clk),
      .rst_n         (rst_n),
      .launch_row    (launch_row),
      .feed_array_act(feed_array_act),
      .feed_array_tag(feed_array_tag)
  );

  assign feed_regs_row_launch = launch_row.ctrl.valid;

  // B block scales of a pass are to be presented with its last weight row and
  // the same bank, which puts them under the launch-time rule of the weights.
  assign feed_colred_bscale = '0;
  assign feed_spad_scale_valid = 1'b0;
  assign feed_spad_scale = '0;

  assign feed_seq_idle = (launch_ptr_q == wr_ptr_q) && wt_rd_idle && act_rd_idle;

  // scale reads are not issued until block scales are supported
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_scale;
  assign unused_scale = ^{spad_feed_scale_ready, spad_feed_scale_valid, spad_feed_scale};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
