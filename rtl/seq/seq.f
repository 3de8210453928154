rtl/seq/jm_seq.sv
