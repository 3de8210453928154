[tasks]
order
cover

[options]
order: mode bmc
order: depth 10
cover: mode cover
cover: depth 12

[engines]
order: abc bmc3
cover: smtbmc yices

[script]
read_slang jm_pkg.sv jm_fifo.sv jm_dma_pkg.sv jm_dma.sv jm_dma_engine_model.sv jm_dma_rd.sv jm_dma_wr.sv jm_dma_formal.sv --top jm_dma_formal
hierarchy -top jm_dma_formal
setundef -undriven -anyseq
prep -top jm_dma_formal

[files]
../../../../rtl/jm_pkg.sv
../../../../rtl/common/jm_fifo.sv
../../../../rtl/dma/jm_dma_pkg.sv
../../../../rtl/dma/jm_dma.sv
jm_dma_engine_model.sv
jm_dma_rd.sv
jm_dma_wr.sv
jm_dma_formal.sv
