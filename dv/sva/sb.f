dv/sva/jm_sb_shadow.sv
dv/sva/jm_sb_chk.sv
dv/sva/jm_sb_bind.sv
