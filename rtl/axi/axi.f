rtl/axi/jm_axi_slice.sv
rtl/axi/jm_axi_addr.sv
rtl/axi/jm_axi_mst.sv
