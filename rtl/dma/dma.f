rtl/dma/jm_dma_pkg.sv
rtl/dma/jm_dma_intake.sv
rtl/dma/jm_dma_agen.sv
rtl/dma/jm_dma_pair_fifo.sv
rtl/dma/jm_dma_rd_pack.sv
rtl/dma/jm_dma_rd.sv
rtl/dma/jm_dma_wr_pack.sv
rtl/dma/jm_dma_wr_buf.sv
rtl/dma/jm_dma_wr.sv
rtl/dma/jm_dma.sv
