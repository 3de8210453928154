dv/sva/jm_spad_chk.sv
dv/sva/jm_spad_arb_chk.sv
dv/sva/jm_spad_bank_chk.sv
dv/sva/jm_spad_bind.sv
dv/sva/jm_spad_arb_bind.sv
dv/sva/jm_spad_bank_bind.sv
