rtl/common/jm_ram_1r1w.sv
rtl/common/jm_lzc.sv
rtl/common/jm_valid_pipe.sv
rtl/common/jm_fp32_add.sv
rtl/acc/jm_acc_slice.sv
rtl/acc/jm_acc.sv
