`verilator_config
// the shared package is linted with the top level, not with this unit
lint_off -rule DECLFILENAME -file "*jm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*jm_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*jm_pkg.sv"
// the feeder package is read but not used when the sequencer is linted alone
lint_off -rule UNUSEDPARAM -file "*jm_feed_pkg.sv"
