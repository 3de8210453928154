dv/sva/jm_feed_chk.sv
dv/sva/jm_feed_reader_chk.sv
dv/sva/jm_feed_tpose_chk.sv
dv/sva/jm_feed_wtcol_chk.sv
dv/sva/jm_seq_chk.sv
dv/sva/jm_feed_bind.sv
