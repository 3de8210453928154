module jm_sfu_stage
  import jm_sfu_pkg::*;
  import jm_sfu_table_pkg::*;
#(
    parameter int unsigned ITERATION = 1
) (
    input logic clk,
    input logic rst_n,

    input logic     in_valid,
    input sfu_tag_t in_tag,
    input sfu_vec_t in_vec,

    output logic     out_valid,
    output sfu_tag_t out_tag,
    output sfu_vec_t out_vec
);

  localparam logic signed [SFU_W-1:0] ANGLE = sfu_atanh(ITERATION);
  localparam logic signed [SFU_W-1:0] STEP = SFU_ONE >>> ITERATION;

  sfu_vec_t vec_d;

  always_comb begin
    logic signed [SFU_W-1:0] x_shift;
    logic signed [SFU_W-1:0] y_shift;
    logic up;

    x_shift = in_vec.x >>> ITERATION;
    y_shift = in_vec.y >>> ITERATION;
    up = (in_vec.mode == MODE_ROTATE) ? !in_vec.z[SFU_W-1] : in_vec.y[SFU_W-1];
    vec_d = in_vec;

    unique case (in_vec.mode)
      MODE_ROTATE, MODE_VECTOR: begin
        vec_d.x = up ? in_vec.x + y_shift : in_vec.x - y_shift;
        vec_d.y = up ? in_vec.y + x_shift : in_vec.y - x_shift;
        vec_d.z = up ? in_vec.z - ANGLE : in_vec.z + ANGLE;
      end
      MODE_DIVIDE: begin
        vec_d.y = up ? in_vec.y + x_shift : in_vec.y - x_shift;
        vec_d.z = up ? in_vec.z - STEP : in_vec.z + STEP;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_tag <= in_tag;
      out_vec <= vec_d;
    end
  end

endmodule
