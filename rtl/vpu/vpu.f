rtl/common/jm_fp32_mul.sv
rtl/vpu/jm_vpu.sv
