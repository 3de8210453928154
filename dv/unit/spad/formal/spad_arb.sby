[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang jm_pkg.sv jm_spad_age.sv jm_spad_arb.sv jm_spad_arb_formal.sv --top jm_spad_arb_formal
prep -top jm_spad_arb_formal

[files]
../../../../rtl/jm_pkg.sv
../../../../rtl/spad/jm_spad_age.sv
../../../../rtl/spad/jm_spad_arb.sv
jm_spad_arb_formal.sv
