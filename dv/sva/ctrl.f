dv/sva/jm_axi_mst_chk.sv
dv/sva/jm_regs_chk.sv
dv/sva/jm_cmd_chk.sv
dv/sva/jm_ctrl_bind.sv
