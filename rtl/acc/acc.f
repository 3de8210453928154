rtl/common/jm_ram_1r1w.sv
rtl/common/jm_fp32_add.sv
rtl/acc/jm_acc_slice.sv
rtl/acc/jm_acc.sv
