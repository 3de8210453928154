rtl/array/jm_array_pkg.sv
rtl/array/jm_pe_decode.sv
rtl/array/jm_pe_decode_fp4.sv
rtl/array/jm_prefix_add.sv
rtl/array/jm_pe.sv
rtl/array/jm_pe_col.sv
rtl/array/jm_pe_col_large.sv
rtl/array/jm_pe_array.sv
