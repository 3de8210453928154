rtl/vpu/jm_vpu_pkg.sv
rtl/common/jm_fp32_mul.sv
rtl/vpu/jm_vpu_pipe.sv
rtl/vpu/jm_vpu_delay.sv
rtl/vpu/jm_vpu_combine.sv
rtl/vpu/jm_vpu_pair.sv
rtl/vpu/jm_vpu_reduce.sv
rtl/vpu/jm_vpu_tofp.sv
rtl/vpu/jm_vpu_cvt.sv
rtl/vpu/jm_vpu_lane_in.sv
rtl/vpu/jm_vpu_lane_out.sv
rtl/vpu/jm_vpu_ram_fifo.sv
rtl/vpu/jm_vpu_vec.sv
rtl/vpu/jm_vpu_src.sv
rtl/vpu/jm_vpu_out.sv
rtl/vpu/jm_vpu_intake.sv
rtl/vpu/jm_vpu_rd.sv
rtl/vpu/jm_vpu_issue.sv
rtl/vpu/jm_vpu_lanes_out.sv
rtl/vpu/jm_vpu.sv
