dv/sva/jm_fifo_chk.sv
dv/sva/jm_fifo_bind.sv
-f dv/sva/ctrl.f
-f dv/sva/sb.f
-f dv/sva/dma.f
-f dv/sva/spad.f
-f dv/sva/array.f
-f dv/sva/feed.f
dv/sva/jm_seq_dma_chk.sv
dv/sva/jm_seq_bind.sv
-f dv/sva/acc.f
dv/sva/jm_acc_abort_chk.sv
dv/sva/jm_acc_abort_bind.sv
-f dv/sva/sfu.f
-f dv/sva/release.f
dv/sva/jm_abort_chk.sv
dv/sva/jm_abort_bind.sv
