dv/sva/jm_sfu_chk.sv
dv/sva/jm_sfu_bind.sv
