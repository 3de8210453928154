dv/sva/jm_pe_array_chk.sv
dv/sva/jm_colred_chk.sv
dv/sva/jm_pe_array_bind.sv
dv/sva/jm_colred_bind.sv
