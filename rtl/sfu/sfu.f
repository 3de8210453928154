rtl/sfu/jm_sfu_table_pkg.sv
rtl/sfu/jm_sfu_pkg.sv
rtl/sfu/jm_sfu_stage.sv
rtl/sfu/jm_sfu_reduce.sv
rtl/sfu/jm_sfu_operands.sv
rtl/sfu/jm_sfu_round.sv
rtl/sfu/jm_sfu_lane.sv
rtl/sfu/jm_sfu.sv
