rtl/colred/jm_colred_lzc.sv
rtl/colred/jm_colred_round.sv
rtl/colred/jm_colred_col.sv
rtl/colred/jm_colred.sv
