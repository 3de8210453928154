module jm_axi_slice #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic main_valid_q;
  logic skid_valid_q;
  logic ready_q;
  T main_q;
  T skid_q;
  logic in_fire;
  logic main_free;
  logic main_valid_next;
  logic skid_valid_next;

  assign in_ready  = ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_q;
  assign in_fire   = in_valid && ready_q;
  assign main_free = !main_valid_q || out_ready;

  always_comb begin
    main_valid_next = main_valid_q;
    skid_valid_next = skid_valid_q;
    if (main_free) begin
      main_valid_next = skid_valid_q || in_fire;
      skid_valid_next = 1'b0;
    end else if (in_fire) begin
      skid_valid_next = 1'b1;
    end
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      main_valid_q <= main_valid_next;
      skid_valid_q <= skid_valid_next;
      ready_q      <= !skid_valid_next;
    end
  end

  // payload
  always_ff @(posedge clk) begin
    if (main_free) begin
      main_q <= skid_valid_q ? skid_q : in_data;
    end
    if (!main_free && in_fire) begin
      skid_q <= in_data;
    end
  end

endmodule
