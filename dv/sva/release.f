dv/sva/jm_release_feed_port.sv
dv/sva/jm_release_chk.sv
dv/sva/jm_release_bind.sv
