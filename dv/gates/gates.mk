# gate-level simulation of the synthesized small top, outside CI

IVERILOG ?= iverilog
VVP ?= vvp
GATES_DIR := $(BUILD_DIR)/gates
GATES_NETLIST_DIR ?= $(SYN_DIR)
GATES_TIMEOUT ?= 21600
GATES_TB := dv/gates/jm_gates_tb.sv
GATES_MODELS := dv/models/fakeram7_256x256.sv dv/models/fakeregfile_128x64.sv
GATES_NETLISTS = $(addprefix $(GATES_NETLIST_DIR)/,top_small.v \
	$(addsuffix .v,$(call syn_block_units,top_small)))
GATES_CELL_LIBS := $(filter-out %fakeram7_256x256.lib %fakeregfile_128x64.lib,$(SYN_LIBERTY))

.PHONY: gates gates-rtl gates-netlists

# the netlists come from make synth and are never rebuilt here, so a copied set is used as is
gates-netlists:
	@for file in $(GATES_NETLISTS); do \
	  [ -s $$file ] || { echo "gates: missing netlist $$file (make synth)"; exit 1; }; \
	done

# simulation models of the standard cells from their Liberty functions
$(GATES_DIR)/asap7_cells.v: $(GATES_CELL_LIBS)
	@mkdir -p $(GATES_DIR)
	yosys -q -p "$(foreach lib,$^,read_liberty -ignore_miss_func $(lib);) write_verilog -noattr $@.tmp" \
	  > $(GATES_DIR)/cells.log 2>&1 || { tail -20 $(GATES_DIR)/cells.log; exit 1; }
	@mv $@.tmp $@

$(GATES_DIR)/jm_gates.vvp: $(GATES_DIR)/asap7_cells.v $(GATES_TB) $(GATES_MODELS) gates-netlists
	@echo "gates: compile"
	@$(IVERILOG) -g2012 -s jm_gates_tb -o $@ $(GATES_DIR)/asap7_cells.v $(GATES_NETLISTS) \
	  $(GATES_MODELS) $(GATES_TB) \
	  > $(GATES_DIR)/compile.log 2>&1 || { tail -20 $(GATES_DIR)/compile.log; exit 1; }

gates: $(GATES_DIR)/jm_gates.vvp
	@echo "gates: run"
	@timeout $(GATES_TIMEOUT) $(VVP) -n $< > $(GATES_DIR)/run.log 2>&1; \
	  code=$$?; tail -5 $(GATES_DIR)/run.log; \
	  [ $$code -eq 0 ] || { echo "gates: vvp exit code $$code"; exit 1; }; \
	  grep -q '^PASS gates_gemm_s8' $(GATES_DIR)/run.log || { echo "gates: no PASS line"; exit 1; }

# the same testbench on the RTL, which shows that its stimulus and checks are sound
$(GATES_DIR)/rtl/jm_gates_tb: $(GATES_TB) $(shell python3 syn/flist.py rtl/jm_mxu.f) $(GATES_MODELS)
	@mkdir -p $(GATES_DIR)/rtl
	@$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style -fno-dfg -DJM_GATES_RTL \
	  -f $(RTL_F) -f $(MODELS_F) $(GATES_TB) --top-module jm_gates_tb --Mdir $(GATES_DIR)/rtl \
	  -o jm_gates_tb > $(GATES_DIR)/rtl/build.log 2>&1 || { tail -20 $(GATES_DIR)/rtl/build.log; exit 1; }

gates-rtl: $(GATES_DIR)/rtl/jm_gates_tb
	@$< > $(GATES_DIR)/rtl/run.log 2>&1; tail -3 $(GATES_DIR)/rtl/run.log
	@grep -q '^PASS gates_gemm_s8' $(GATES_DIR)/rtl/run.log
