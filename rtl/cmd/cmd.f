rtl/cmd/jm_cmd_pkg.sv
rtl/cmd/jm_cmd_fetch.sv
rtl/cmd/jm_cmd_decode_fields.sv
rtl/cmd/jm_cmd_decode_output.sv
rtl/cmd/jm_cmd_decode.sv
rtl/cmd/jm_cmd_write.sv
rtl/cmd/jm_cmd_ranges.sv
rtl/cmd/jm_cmd_queue.sv
rtl/cmd/jm_cmd_control.sv
rtl/cmd/jm_cmd_retire.sv
rtl/cmd/jm_cmd.sv
