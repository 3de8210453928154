rtl/common/jm_fifo.sv
rtl/common/jm_reset_sync.sv
