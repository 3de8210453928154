dv/sva/jm_sfu_chk.sv
dv/sva/jm_sfu_operands_chk.sv
dv/sva/jm_sfu_bind.sv
dv/sva/jm_sfu_operands_bind.sv
