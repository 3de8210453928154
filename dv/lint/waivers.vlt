`verilator_config

// the build class lives in the package so that one import gives every type
lint_off -rule DECLFILENAME -file "*rtl/jm_pkg.sv" -match "*CLASS name: 'jm_cfg'*"

// shared constants, each build and unit uses a different subset
lint_off -rule UNUSEDPARAM -file "*rtl/jm_pkg.sv"

// identifiers are SystemVerilog names, Verilator prefixes them in C++
lint_off -rule SYMRSVDWORD

// the synchronizer stages are reset asynchronously and released synchronously by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/jm_reset_sync.sv"

// write ports of the scratchpad return no data
lint_off -rule UNUSEDSIGNAL -file "*rtl/jm_mxu_top.sv" -match "*spad_unit_rsp*"

// the SFU packages are read only where jm_sfu is instantiated
lint_off -rule UNUSEDPARAM -file "*rtl/sfu/jm_sfu_*pkg.sv"

// the large-build top level is linted against a port-only shell of the PE column
lint_off -rule UNDRIVEN -file "*/lint/shell/jm_pe_col_large.sv"
lint_off -rule UNUSEDSIGNAL -file "*/lint/shell/jm_pe_col_large.sv"
