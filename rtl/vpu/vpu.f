rtl/vpu/jm_vpu.sv
