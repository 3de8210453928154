# one module of a netlist with its cells flattened into it, the modules it instantiates
# stay black boxes
set module $::env(GATES_MODULE)
set name [string trim [read [open $module.name]]]
yosys read_verilog -lib $::env(GATES_STUBS)
yosys read_verilog -sv -lib syn/fakeram7_256x256.bb.sv syn/fakeregfile_128x64.bb.sv
yosys read_verilog -overwrite $module.v
yosys read_verilog $::env(GATES_CELLS)
yosys hierarchy -top $name
yosys proc
yosys flatten
yosys opt_clean -purge
yosys write_verilog -noattr $module.flat.v
