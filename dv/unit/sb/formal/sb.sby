[tasks]
order
live
stall
cover

[options]
order: mode bmc
order: depth 16
live: mode prove
stall: mode prove
cover: mode cover
cover: depth 16

[engines]
order: abc bmc3
live: abc pdr
stall: abc pdr
cover: smtbmc yices

[script]
order: read_slang jm_sb.sv jm_sb_formal.sv --top jm_sb_formal -G CHECK=0
cover: read_slang jm_sb.sv jm_sb_formal.sv --top jm_sb_formal -G CHECK=0
live: read_slang jm_sb.sv jm_sb_formal.sv --top jm_sb_formal -G CHECK=1
stall: read_slang jm_sb.sv jm_sb_formal.sv --top jm_sb_formal -G CHECK=2 -G ENTRIES=2
prep -top jm_sb_formal

[files]
../../../../rtl/sb/jm_sb.sv
jm_sb_formal.sv
