rtl/seq/jm_seq_pkg.sv
rtl/seq/jm_seq_plan.sv
rtl/seq/jm_seq_group.sv
rtl/seq/jm_seq_walk.sv
rtl/seq/jm_seq_credit.sv
rtl/seq/jm_seq_release.sv
rtl/seq/jm_seq_drain.sv
rtl/seq/jm_seq_store.sv
rtl/seq/jm_seq_dma.sv
rtl/seq/jm_seq_done.sv
rtl/seq/jm_seq.sv
