rtl/regs/jm_regs.sv
