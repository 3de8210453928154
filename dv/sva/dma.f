dv/sva/jm_dma_chk.sv
dv/sva/jm_dma_agen_chk.sv
dv/sva/jm_dma_pair_fifo_chk.sv
dv/sva/jm_dma_bind.sv
dv/sva/jm_dma_wr_buf_chk.sv
dv/sva/jm_dma_wr_buf_bind.sv
