dv/sva/jm_acc_chk.sv
dv/sva/jm_acc_slice_chk.sv
dv/sva/jm_vpu_chk.sv
dv/sva/jm_vpu_out_chk.sv
dv/sva/jm_vpu_src_chk.sv
dv/sva/jm_acc_bind.sv
dv/sva/jm_vpu_bind.sv
