rtl/spad/jm_ram_sp.sv
rtl/spad/jm_spad_age.sv
rtl/spad/jm_spad_arb.sv
rtl/spad/jm_spad_bank.sv
rtl/spad/jm_spad.sv
