dv/sva/jm_fifo_chk.sv
dv/sva/jm_fifo_bind.sv
-f dv/sva/ctrl.f
-f dv/sva/dma.f
-f dv/sva/spad.f
-f dv/sva/array.f
-f dv/sva/feed.f
-f dv/sva/acc.f
-f dv/sva/sfu.f
