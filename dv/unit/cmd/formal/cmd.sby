[tasks]
order
stop
abort
cover

[options]
order: mode bmc
order: depth 12
stop: mode bmc
stop: depth 12
abort: mode prove
abort: depth 1
cover: mode cover
cover: depth 13

[engines]
order: abc bmc3
stop: abc bmc3
abort: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang jm_pkg.sv jm_fifo.sv jm_cmd_pkg.sv jm_cmd_queue.sv jm_cmd_ranges.sv jm_cmd_write.sv jm_cmd_control.sv jm_cmd_retire.sv jm_cmd.sv fetch_standin.sv decode_standin.sv jm_cmd_formal.sv --top jm_cmd_formal -G STRICT_STOP=0
stop: read_slang jm_pkg.sv jm_fifo.sv jm_cmd_pkg.sv jm_cmd_queue.sv jm_cmd_ranges.sv jm_cmd_write.sv jm_cmd_control.sv jm_cmd_retire.sv jm_cmd.sv fetch_standin.sv decode_standin.sv jm_cmd_formal.sv --top jm_cmd_formal -G STRICT_STOP=1
abort: read_slang jm_pkg.sv jm_fifo.sv jm_cmd_pkg.sv jm_cmd_queue.sv jm_cmd_ranges.sv jm_cmd_write.sv jm_cmd_control.sv jm_cmd_retire.sv jm_cmd.sv fetch_standin.sv decode_standin.sv jm_cmd_formal.sv --top jm_cmd_formal -G ABORT_HOLD=1
cover: read_slang jm_pkg.sv jm_fifo.sv jm_cmd_pkg.sv jm_cmd_queue.sv jm_cmd_ranges.sv jm_cmd_write.sv jm_cmd_control.sv jm_cmd_retire.sv jm_cmd.sv fetch_standin.sv decode_standin.sv jm_cmd_formal.sv --top jm_cmd_formal -G STRICT_STOP=0
prep -top jm_cmd_formal

[files]
../../../../rtl/jm_pkg.sv
../../../../rtl/common/jm_fifo.sv
../../../../rtl/cmd/jm_cmd_pkg.sv
../../../../rtl/cmd/jm_cmd_queue.sv
../../../../rtl/cmd/jm_cmd_ranges.sv
../../../../rtl/cmd/jm_cmd_write.sv
../../../../rtl/cmd/jm_cmd_control.sv
../../../../rtl/cmd/jm_cmd_retire.sv
../../../../rtl/cmd/jm_cmd.sv
fetch_standin.sv
decode_standin.sv
jm_cmd_formal.sv
