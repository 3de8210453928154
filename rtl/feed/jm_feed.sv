module jm_feed
  import jm_pkg::*;
  import jm_feed_pkg::*;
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
  localparam int unsigned LINE_BITS = 8 * jm_spad_line_bytes(BUILD);
  localparam int unsigned LINE_ADDR_W = $clog2(jm_spad_bytes(BUILD) / jm_spad_line_bytes(BUILD));
  localparam int unsigned PASS_DEPTH = 4;
  localparam int unsigned PASS_IDX_W = $clog2(PASS_DEPTH);
  localparam int unsigned PTR_W = PASS_IDX_W + 1;
  localparam int unsigned ACT_DEPTH = 8;
  localparam int unsigned WT_DEPTH = 8;
  localparam int unsigned SCALE_DEPTH = 8;
  localparam int unsigned WT_BANKS = 2;
  localparam int unsigned DIM_W = 17;

  typedef cfg::act_row_t act_row_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LINE_BITS-1:0] line_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  // queued pass with its weight bank
  typedef struct packed {
    logic     bank;
    jm_pass_t pass;
  } pass_entry_t;

  pass_entry_t                         pass_table_q      [PASS_DEPTH];
  ptr_t                                wr_ptr_q;
  ptr_t                                wt_rd_ptr_q;
  ptr_t                                wt_wr_ptr_q;
  ptr_t                                act_rd_ptr_q;
  ptr_t                                scale_rd_ptr_q;
  ptr_t                                launch_ptr_q;
  logic                                bank_next_q;
  logic          [  WT_BANKS-1:0]      bank_loaded_q;

  logic                                pass_push;
  // each agent reads only its own fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  pass_entry_t                         wt_rd_entry;
  pass_entry_t                         wt_wr_entry;
  pass_entry_t                         act_rd_entry;
  pass_entry_t                         scale_rd_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  pass_entry_t                         launch_entry;
  logic                                wt_rd_done;
  logic                                act_rd_done;
  logic                                scale_rd_done;
  logic                                wt_wr_done;
  logic                                launch_done;
  logic                                wt_rd_idle;
  logic                                act_rd_idle;
  logic                                scale_rd_idle;

  logic                                wt_req_valid;
  logic                                wt_req_ready;
  line_addr_t                          wt_req_line;
  jm_feed_meta_t                       wt_req_meta;
  logic                                wt_line_valid;
  logic                                wt_line_pop;
  line_t                               wt_line;
  jm_feed_meta_t                       wt_line_meta;

  logic                                act_req_valid;
  logic                                act_req_ready;
  line_addr_t                          act_req_line;
  jm_feed_meta_t                       act_req_meta;
  logic                                act_row_valid;
  logic                                act_row_pop;
  line_t                               act_row;
  jm_feed_meta_t                       act_row_meta;

  logic                                scale_req_valid;
  logic                                scale_req_ready;
  line_addr_t                          scale_req_line;
  jm_feed_meta_t                       scale_req_meta;
  logic                                scale_line_valid;
  logic                                scale_line_pop;
  line_t                               scale_line;
  // scale lines carry no offset, the picker computes it
  /* verilator lint_off UNUSEDSIGNAL */
  jm_feed_meta_t                       scale_line_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                a_scale_valid;
  logic                                a_scale_pop;
  logic          [BLOCKS_MAX-1:0][7:0] a_scale;

  logic                                launch_valid;
  logic                                launch_go;
  logic                                launch_split;
  act_row_t                            launch_row;
  logic          [      ROWS-1:0][7:0] launch_split_data;

  // pass queue
  assign seq_feed_pass_ready = (ptr_t'(wr_ptr_q - launch_ptr_q) != ptr_t'(PASS_DEPTH))
      && !cmd_eng_abort;
  assign pass_push = seq_feed_pass_valid && seq_feed_pass_ready;

  always_ff @(posedge clk) begin
    if (pass_push) begin
      pass_table_q[wr_ptr_q[PASS_IDX_W-1:0]] <= '{bank: bank_next_q, pass: seq_feed_pass};
    end
  end

  assign wt_rd_entry    = pass_table_q[wt_rd_ptr_q[PASS_IDX_W-1:0]];
  assign wt_wr_entry    = pass_table_q[wt_wr_ptr_q[PASS_IDX_W-1:0]];
  assign act_rd_entry   = pass_table_q[act_rd_ptr_q[PASS_IDX_W-1:0]];
  assign scale_rd_entry = pass_table_q[scale_rd_ptr_q[PASS_IDX_W-1:0]];
  assign launch_entry   = pass_table_q[launch_ptr_q[PASS_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      wt_rd_ptr_q <= '0;
      wt_wr_ptr_q <= '0;
      act_rd_ptr_q <= '0;
      scale_rd_ptr_q <= '0;
      launch_ptr_q <= '0;
    end else if (cmd_eng_abort) begin
      wr_ptr_q <= '0;
      wt_rd_ptr_q <= '0;
      wt_wr_ptr_q <= '0;
      act_rd_ptr_q <= '0;
      scale_rd_ptr_q <= '0;
      launch_ptr_q <= '0;
    end else begin
      if (pass_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (wt_rd_done) begin
        wt_rd_ptr_q <= wt_rd_ptr_q + 1'b1;
      end
      if (wt_wr_done) begin
        wt_wr_ptr_q <= wt_wr_ptr_q + 1'b1;
      end
      if (act_rd_done) begin
        act_rd_ptr_q <= act_rd_ptr_q + 1'b1;
      end
      if (scale_rd_done) begin
        scale_rd_ptr_q <= scale_rd_ptr_q + 1'b1;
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

  // weight lines, the B scales of a pass ahead of its rows
  jm_feed_walk #(
      .BUILD(BUILD)
  ) u_wt_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (cmd_eng_abort),
      .pass_valid          (wt_rd_ptr_q != wr_ptr_q),
      .pass_scale_addr     (wt_rd_entry.pass.b_scale_addr),
      .pass_scale_stride   (wt_rd_entry.pass.scale_stride),
      .pass_scale_items    (wt_rd_entry.pass.b_scaled ? wt_rd_entry.pass.n_valid : '0),
      .pass_scale_count    (feed_blocks(wt_rd_entry.pass.k_valid)),
      .pass_data_addr      (wt_rd_entry.pass.b_addr),
      .pass_data_stride    (wt_rd_entry.pass.b_stride),
      .pass_data_lines     (wt_rd_entry.pass.k_valid),
      .pass_data_interleave(feed_split(BUILD, wt_rd_entry.pass.a_fmt, wt_rd_entry.pass.b_fmt)),
      .pass_done           (wt_rd_done),
      .req_valid           (wt_req_valid),
      .req_ready           (wt_req_ready),
      .req_line            (wt_req_line),
      .req_meta            (wt_req_meta)
  );

  jm_feed_reader #(
      .BUILD(BUILD),
      .DEPTH(WT_DEPTH)
  ) u_wt_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (cmd_eng_abort),
      .in_valid      (wt_req_valid),
      .in_ready      (wt_req_ready),
      .in_line       (wt_req_line),
      .in_meta       (wt_req_meta),
      .spad_req_valid(feed_spad_wt_valid),
      .spad_req_ready(spad_feed_wt_ready),
      .spad_req      (feed_spad_wt),
      .spad_rsp_valid(spad_feed_wt_valid),
      .spad_rsp      (spad_feed_wt),
      .out_valid     (wt_line_valid),
      .out_ready     (wt_line_pop),
      .out_data      (wt_line),
      .out_meta      (wt_line_meta),
      .idle          (wt_rd_idle)
  );

  // activation rows
  jm_feed_walk #(
      .BUILD(BUILD)
  ) u_act_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (cmd_eng_abort),
      .pass_valid          (act_rd_ptr_q != wr_ptr_q),
      .pass_scale_addr     ('0),
      .pass_scale_stride   ('0),
      .pass_scale_items    ('0),
      .pass_scale_count    ('0),
      .pass_data_addr      (act_rd_entry.pass.a_addr),
      .pass_data_stride    (act_rd_entry.pass.a_stride),
      .pass_data_lines     (DIM_W'(act_rd_entry.pass.rows)),
      .pass_data_interleave(1'b0),
      .pass_done           (act_rd_done),
      .req_valid           (act_req_valid),
      .req_ready           (act_req_ready),
      .req_line            (act_req_line),
      .req_meta            (act_req_meta)
  );

  jm_feed_reader #(
      .BUILD(BUILD),
      .DEPTH(ACT_DEPTH)
  ) u_act_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (cmd_eng_abort),
      .in_valid      (act_req_valid),
      .in_ready      (act_req_ready),
      .in_line       (act_req_line),
      .in_meta       (act_req_meta),
      .spad_req_valid(feed_spad_act_valid),
      .spad_req_ready(spad_feed_act_ready),
      .spad_req      (feed_spad_act),
      .spad_rsp_valid(spad_feed_act_valid),
      .spad_rsp      (spad_feed_act),
      .out_valid     (act_row_valid),
      .out_ready     (act_row_pop),
      .out_data      (act_row),
      .out_meta      (act_row_meta),
      .idle          (act_rd_idle)
  );

  // A block scales, one group per row
  jm_feed_walk #(
      .BUILD(BUILD)
  ) u_scale_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (cmd_eng_abort),
      .pass_valid          (scale_rd_ptr_q != wr_ptr_q),
      .pass_scale_addr     (scale_rd_entry.pass.a_scale_addr),
      .pass_scale_stride   (scale_rd_entry.pass.scale_stride),
      .pass_scale_items    (scale_rd_entry.pass.a_scaled ? DIM_W'(scale_rd_entry.pass.rows) : '0),
      .pass_scale_count    (feed_blocks(scale_rd_entry.pass.k_valid)),
      .pass_data_addr      ('0),
      .pass_data_stride    ('0),
      .pass_data_lines     ('0),
      .pass_data_interleave(1'b0),
      .pass_done           (scale_rd_done),
      .req_valid           (scale_req_valid),
      .req_ready           (scale_req_ready),
      .req_line            (scale_req_line),
      .req_meta            (scale_req_meta)
  );

  jm_feed_reader #(
      .BUILD(BUILD),
      .DEPTH(SCALE_DEPTH)
  ) u_scale_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (cmd_eng_abort),
      .in_valid      (scale_req_valid),
      .in_ready      (scale_req_ready),
      .in_line       (scale_req_line),
      .in_meta       (scale_req_meta),
      .spad_req_valid(feed_spad_scale_valid),
      .spad_req_ready(spad_feed_scale_ready),
      .spad_req      (feed_spad_scale),
      .spad_rsp_valid(spad_feed_scale_valid),
      .spad_rsp      (spad_feed_scale),
      .out_valid     (scale_line_valid),
      .out_ready     (scale_line_pop),
      .out_data      (scale_line),
      .out_meta      (scale_line_meta),
      .idle          (scale_rd_idle)
  );

  jm_feed_pick #(
      .BUILD(BUILD)
  ) u_scale_pick (
      .clk(clk),
      .rst_n(rst_n),
      .flush(cmd_eng_abort),
      .pass_scale_addr(launch_entry.pass.a_scale_addr),
      .pass_scale_stride(launch_entry.pass.scale_stride),
      .pass_scale_items (launch_valid && launch_entry.pass.a_scaled ?
          DIM_W'(launch_entry.pass.rows) : '0),
      .pass_scale_count(feed_blocks(launch_entry.pass.k_valid)),
      .line_valid(scale_line_valid),
      .line_pop(scale_line_pop),
      .line_data(scale_line),
      .out_valid(a_scale_valid),
      .out_ready(a_scale_pop),
      .out_scale(a_scale)
  );

  // weight writes into the bank left idle by the launcher
  jm_feed_wt #(
      .BUILD(BUILD)
  ) u_wt (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (cmd_eng_abort),
      .pass_valid        (wt_wr_ptr_q != wr_ptr_q),
      .pass_bank         (wt_wr_entry.bank),
      .pass_bank_free    (!bank_loaded_q[wt_wr_entry.bank]),
      .pass              (wt_wr_entry.pass),
      .pass_done         (wt_wr_done),
      .line_valid        (wt_line_valid),
      .line_pop          (wt_line_pop),
      .line_data         (wt_line),
      .line_meta         (wt_line_meta),
      .launch_go         (launch_go),
      .launch_bank       (launch_entry.bank),
      .launch_split      (launch_split),
      .feed_array_wt     (feed_array_wt),
      .feed_colred_bscale(feed_colred_bscale)
  );

  // a bank is loaded from its last weight write until its last row is launched
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_loaded_q <= '0;
    end else if (cmd_eng_abort) begin
      bank_loaded_q <= '0;
    end else begin
      for (int b = 0; b < WT_BANKS; b++) begin
        if (wt_wr_done && (wt_wr_entry.bank == b[0])) begin
          bank_loaded_q[b] <= 1'b1;
        end else if (launch_done && (launch_entry.bank == b[0])) begin
          bank_loaded_q[b] <= 1'b0;
        end
      end
    end
  end

  // launch decision
  assign launch_valid = (launch_ptr_q != wr_ptr_q);

  jm_feed_launch #(
      .BUILD(BUILD)
  ) u_launch (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (cmd_eng_abort),
      .pass_valid       (launch_valid),
      .pass_bank        (launch_entry.bank),
      .pass_loaded      (bank_loaded_q[launch_entry.bank]),
      .pass             (launch_entry.pass),
      .pass_done        (launch_done),
      .row_valid        (act_row_valid),
      .row_pop          (act_row_pop),
      .row_data         (act_row),
      .row_meta         (act_row_meta),
      .scale_valid      (a_scale_valid),
      .scale_pop        (a_scale_pop),
      .scale            (a_scale),
      .launch_go        (launch_go),
      .launch_split     (launch_split),
      .launch_row       (launch_row),
      .launch_split_data(launch_split_data)
  );

  // skew
  jm_feed_skew #(
      .BUILD(BUILD)
  ) u_skew (
      .clk              (clk),
      .rst_n            (rst_n),
      .launch_row       (launch_row),
      .launch_split_data(launch_split_data),
      .feed_array_act   (feed_array_act),
      .feed_array_tag   (feed_array_tag)
  );

  assign feed_regs_row_launch = launch_row.ctrl.valid;

  assign feed_seq_idle = (launch_ptr_q == wr_ptr_q) && wt_rd_idle && act_rd_idle && scale_rd_idle;

endmodule
