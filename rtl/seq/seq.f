rtl/seq/jm_seq_pkg.sv
rtl/seq/jm_seq_plan.sv
rtl/seq/jm_seq_group.sv
rtl/seq/jm_seq_walk.sv
rtl/seq/jm_seq_release.sv
rtl/seq/jm_seq.sv
