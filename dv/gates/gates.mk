# gate-level checks of the synthesized small build, outside CI

IVERILOG ?= iverilog
VVP ?= vvp
SLANG ?= slang
GATES_DIR := $(BUILD_DIR)/gates
GATES_NETLIST_DIR ?= $(SYN_DIR)
GATES_UNIT_DIR ?= $(SYN_DIR)
GATES_TIMEOUT ?= 21600
GATES_X_TIMEOUT ?= 3600
GATES_LOCK ?=
GATES_TOP_TESTS ?= gemm_s8_s8 pp_softmax
GATES_MODELS := dv/models/fakeram7_256x256.sv dv/models/fakeregfile_128x64.sv
GATES_CELL_LIBS := $(filter-out %fakeram7_256x256.lib %fakeregfile_128x64.lib,$(SYN_LIBERTY))
GATES_RTL = $(shell python3 syn/flist.py syn/macros.f rtl/jm_mxu.f $(SYN_EXTRA_F))

# units that syn/synth.mk does not synthesize, through the same flow
GATES_SYN_UNITS := $(filter-out $(SYN_UNITS),reset_sync regs axi_mst spad pe_array_small \
	pe_col_small colred_small acc_small)
syn_design_reset_sync ?= jm_reset_sync
syn_design_regs ?= jm_regs
syn_params_regs ?= BUILD jm_pkg::JM_BUILD_SMALL
syn_design_axi_mst ?= jm_axi_mst
syn_params_axi_mst ?= BUILD jm_pkg::JM_BUILD_SMALL
syn_design_spad ?= jm_spad
syn_params_spad ?= BUILD jm_pkg::JM_BUILD_SMALL
syn_design_pe_array_small ?= jm_pe_array
syn_params_pe_array_small ?= BUILD jm_pkg::JM_BUILD_SMALL
syn_blocks_pe_array_small ?= pe_col_small:jm_pe_col
syn_design_pe_col_small ?= jm_pe_col
syn_params_pe_col_small ?= BUILD jm_pkg::JM_BUILD_SMALL
syn_blocks_pe_col_small ?= pe:jm_pe
syn_design_colred_small ?= jm_colred
syn_params_colred_small ?= BUILD jm_pkg::JM_BUILD_SMALL
syn_blocks_colred_small ?= colred_col_small:jm_colred_col colred_col_small_upper:jm_colred_col_upper
syn_design_acc_small ?= jm_acc
syn_params_acc_small ?= BUILD jm_pkg::JM_BUILD_SMALL
syn_blocks_acc_small ?= acc_slice_small:jm_acc_slice

.PHONY: gates gates-top gates-x gates-synth

gates-synth: $(foreach unit,$(GATES_SYN_UNITS),$(SYN_DIR)/$(unit).v)

$(foreach unit,$(GATES_SYN_UNITS),$(SYN_DIR)/$(unit).v): $(SYN_DIR)/%.v: $(SYN_SOURCES)
	$(syn_netlist_rule)

gates: gates-x gates-top

# simulation models of the standard cells from their Liberty functions
$(GATES_DIR)/asap7_cells.v: $(GATES_CELL_LIBS)
	@mkdir -p $(GATES_DIR)
	yosys -q -p "$(foreach lib,$^,read_liberty -ignore_miss_func $(lib);) write_verilog -noattr $@.tmp" \
	  > $(GATES_DIR)/cells.log 2>&1 || { tail -20 $(GATES_DIR)/cells.log; exit 1; }
	@mv $@.tmp $@

# the netlists come from make synth and make gates-synth and are never rebuilt here
gates_need = @for file in $(1); do \
	  [ -s $$file ] || { echo "gates: missing netlist $$file (make synth gates-synth)"; exit 1; }; \
	done

# every unit of the small top and every block from X through reset, idle but with X payload
GATES_X_UNITS := reset_sync regs cmd_small sb axi_mst dma_small spad seq_small feed_small \
	pe_array_small pe_col_small colred_small acc_small vpu_small pe pe_fp4_lane1 colred_col_small \
	colred_col_small_upper acc_slice_small sfu_lane fp32_add cordic_stage \
	$(filter feed_tpose_small feed_wtcol_small,$(SYN_UNITS))
GATES_X_DIR := $(GATES_DIR)/x
gates_x_flags_reset_sync := --reset rst_n_in --control '^rst_n_out$$'

# The PE array and the post-processor do not fit in Icarus with their blocks. Their
# columns and lanes are checked alone, and in the check of the logic around them every
# instance is a stub that the testbench drives and checks.
gates_x_cut_pe_array_small := pe_col_small
gates_x_cut_vpu_small := sfu_lane

# a block can read blocks of its own, as the post-processor reads its lanes
gates_blocks = $(foreach block,$(call syn_block_units,$(1)),$(block) $(call syn_block_units,$(block)))
gates_unit_netlists = $(addprefix $(GATES_UNIT_DIR)/,$(addsuffix .v,$(1) $(call gates_blocks,$(1))))
gates_x_netlists = $(if $(gates_x_cut_$(1)),$(GATES_UNIT_DIR)/$(1).v,$(call gates_unit_netlists,$(1)))

.PRECIOUS: $(GATES_DIR)/%/netlists $(GATES_DIR)/%/netlist.v $(GATES_DIR)/%/flat.v \
	$(GATES_DIR)/%/blocks/order.txt $(GATES_DIR)/%/obj/blocks.done $(GATES_DIR)/%/obj/Vjm_mxu_top.mk \
	$(GATES_X_DIR)/%/jm_x_tb.v

# The netlists are named by their absolute paths, which no synthesis rule matches, so that a
# netlist older than the RTL is simulated as it is and a missing one fails
$(GATES_DIR)/%/netlists: $$(abspath $$(gates_netlists_$$*))
	$(call gates_need,$(gates_netlists_$*))
	@mkdir -p $(dir $@)
	@md5sum $(gates_netlists_$*) > $@

$(GATES_DIR)/%/netlist.v: $(GATES_DIR)/%/netlists
	@cat $(gates_netlists_$*) > $@.tmp
	@mv $@.tmp $@

$(foreach unit,$(GATES_X_UNITS),$(eval gates_netlists_x/$(unit) = $$(call gates_x_netlists,$(unit))))

$(GATES_X_DIR)/%/jm_x_tb.v: dv/gates/x_tb.py $(GATES_X_DIR)/%/netlists
	@python3 dv/gates/x_tb.py --module $(syn_design_$*) --params "$(syn_params_$*)" \
	  --netlist $(GATES_UNIT_DIR)/$*.v --netlist-module $(call syn_module,$*) --name $* --slang $(SLANG) \
	  $(gates_x_flags_$*) $(foreach unit,$(gates_x_cut_$*),--cut "$(call syn_module,$(unit))|$(syn_params_$(unit))") \
	  --inputs $(dir $@)inputs.txt --output $@ $(GATES_RTL)

# A result line is written whatever happens, so that gates-x finds one for every unit. It is
# moved into place at the end, so an interrupted run leaves none
$(GATES_X_DIR)/%/result: $(GATES_DIR)/asap7_cells.v $(GATES_MODELS) $(GATES_X_DIR)/%/jm_x_tb.v \
		$(GATES_X_DIR)/%/netlist.v
	@rm -f $@ $@.tmp
	@echo "gates-x $*: compile"
	@ulimit -v $$(( $(GATES_X_MEMORY) * 1048576 )); \
	  /usr/bin/time -v -o $(dir $@)compile.time timeout $(GATES_X_TIMEOUT) $(IVERILOG) -g2012 \
	  -s jm_x_tb -o $(dir $@)sim.vvp $(GATES_DIR)/asap7_cells.v $(dir $@)netlist.v $(GATES_MODELS) \
	  $(dir $@)jm_x_tb.v > $(dir $@)compile.log 2>&1 || \
	  { echo "FAIL gates_x $* compile, exit code $$?" > $@.tmp; tail -5 $(dir $@)compile.log; }
	@[ -e $@.tmp ] || { echo "gates-x $*: run"; ulimit -v $$(( $(GATES_X_MEMORY) * 1048576 )); \
	  /usr/bin/time -v -o $(dir $@)run.time timeout $(GATES_X_TIMEOUT) $(VVP) -n $(dir $@)sim.vvp \
	    > $(dir $@)run.log 2>&1; code=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) gates_x' $(dir $@)run.log | tail -1); \
	  if [ $$code -ne 0 ]; then echo "FAIL gates_x $* exit code $$code" > $@.tmp; \
	  elif [ -z "$$line" ]; then echo "FAIL gates_x $* no result line" > $@.tmp; \
	  else echo "$$line" > $@.tmp; fi; }
	@mv $@.tmp $@
	@cat $@

# Icarus takes about 12 kB per cell to compile, so only GATES_X_JOBS units compile at once, each
# within GATES_X_MEMORY GB of virtual memory. A larger unit fails on the limit unless it is raised.
GATES_X_JOBS ?= 2
GATES_X_MEMORY ?= 5

gates-x:
	@$(MAKE) --no-print-directory -j$(GATES_X_JOBS) JOBS=$(GATES_X_JOBS) gates-x-results

.PHONY: gates-x-results gates-need-x
gates-need-x:
	$(call gates_need,$(foreach unit,$(GATES_X_UNITS),$(call gates_x_netlists,$(unit))))

gates-x-results: gates-need-x $(foreach unit,$(GATES_X_UNITS),$(GATES_X_DIR)/$(unit)/result)
	@for unit in $(GATES_X_UNITS); do cat $(GATES_X_DIR)/$$unit/result; done
	@! grep -L '^PASS ' $(foreach unit,$(GATES_X_UNITS),$(GATES_X_DIR)/$(unit)/result) | grep -q .

# one top-level test on the small top netlist, under the harness of the top-level tests
GATES_TOP_JOBS ?= 4
gates_netlists_top = $(addprefix $(GATES_NETLIST_DIR)/,top_small.v \
	$(addsuffix .v,$(call gates_blocks,top_small)))

# the same test on the RTL top with some of its units as netlists, for a top netlist that
# does not fit. The array and the special-function lanes stay RTL by default
GATES_MIXED_UNITS ?= reset_sync regs axi_mst cmd_small sb seq_small dma_small spad feed_small \
	colred_small acc_small vpu_small
GATES_MIXED_RTL_BLOCKS ?= sfu_lane
gates_netlists_mixed = $(filter-out $(addprefix $(GATES_UNIT_DIR)/,$(addsuffix .v,$(GATES_MIXED_RTL_BLOCKS))), \
	$(sort $(foreach unit,$(GATES_MIXED_UNITS),$(call gates_unit_netlists,$(unit)))))

# the same test on the small top netlist with the PE array and the special-function lanes as
# RTL. The array's netlist module becomes a wrapper around the RTL array of the small build
gates_netlists_part = $(gates_netlists_top)
gates_split_part = --rtl '^jm_pe$$' --rtl '^jm_sfu_lane$$' --rtl '\$$jm_sfu_lane\.' \
	--wrap '\jm_pe_array$$jm_mxu_top.u_pe_array=jm_pe_array \#(.BUILD(jm_pkg::JM_BUILD_SMALL))'

# Verilator takes about twice the time and memory when it inlines every cell itself, so the
# cells are flattened into each module by Yosys first, GATES_FLATTEN_JOBS modules at a time
GATES_FLATTEN_JOBS ?= 3

$(GATES_DIR)/%/flat.v: $(GATES_DIR)/%/netlist.v $(GATES_DIR)/asap7_cells.v dv/gates/split.py \
		dv/gates/flatten.tcl
	@echo "gates-$*: flatten"
	@rm -rf $(GATES_DIR)/$*/split
	@python3 dv/gates/split.py --dir $(GATES_DIR)/$*/split $(gates_split_$*) $<
	@/usr/bin/time -v -o $(GATES_DIR)/$*/flatten.time \
	  xargs -P $(GATES_FLATTEN_JOBS) -I @ env TMPDIR=/tmp GATES_MODULE=$(GATES_DIR)/$*/split/@ \
	  GATES_STUBS=$(GATES_DIR)/$*/split/stubs.v GATES_CELLS=$(GATES_DIR)/asap7_cells.v \
	  yosys -q -l $(GATES_DIR)/$*/split/@.log -c dv/gates/flatten.tcl \
	  < $(GATES_DIR)/$*/split/modules.txt > $(GATES_DIR)/$*/flatten.log 2>&1 || \
	  { tail -20 $(GATES_DIR)/$*/flatten.log; exit 1; }
	@{ sed 's|$$|.flat.v|; s|^|$(GATES_DIR)/$*/split/|' $(GATES_DIR)/$*/split/modules.txt | xargs cat; \
	  cat $(GATES_DIR)/$*/split/wrappers.sv; } > $@.tmp
	@mv $@.tmp $@

# the RTL files of the modules that a netlist defines are left out, one module being one file
$(GATES_DIR)/mixed/rtl.f $(GATES_DIR)/part/rtl.f: $(GATES_DIR)/%/rtl.f: $(GATES_DIR)/%/flat.v \
		$(shell python3 syn/flist.py $(RTL_F))
	@sed -n 's|^module \([A-Za-z_0-9]*\)(.*|/\1.sv|p' $< > $@.exclude
	@python3 syn/flist.py $(RTL_F) | tr ' ' '\n' | grep -v -F -f $@.exclude > $@

# Verilator expands every instance of a module after elaboration, so the whole top netlist
# took more than 20 GB. The repeated blocks, and the post-processor around its lanes, are
# therefore verilated once each into a library of their own, and the design around them
# reads the wrapper of each library. Verilator's own --hierarchical is not used, because
# every one of its runs parses the whole netlist, and the first stopped at 4 GB on 82 MB.
GATES_HIER_BLOCKS ?= jm_pe jm_pe_col jm_colred_col jm_colred_col_upper jm_acc_slice jm_sfu_lane \
	jm_feed_tpose jm_feed_wtcol jm_vpu
GATES_VFLAGS := -Wno-fatal -Wno-lint -Wno-style -fno-dfg --x-assign unique --x-initial unique \
	-CFLAGS -std=c++17 --output-split 20000
GATES_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

gates_sources_top = -f $(GATES_DIR)/top/blocks/top.f
gates_sources_mixed = -f $(GATES_DIR)/mixed/rtl.f -f $(GATES_DIR)/mixed/blocks/top.f \
	-GBUILD=$(build_value_small) -Wno-PINNOTFOUND
gates_sources_part = -f $(GATES_DIR)/part/rtl.f -f $(GATES_DIR)/part/blocks/top.f \
	$(GATES_DIR)/part/split/wrappers.sv

# Each Verilator run stops at GATES_VERILATOR_MEMORY GB of virtual memory and takes
# GATES_LOCK when it names a lock file. Each writes its own time file, so the peak of the
# build is the largest of them
GATES_VERILATOR_MEMORY ?= 16

$(GATES_DIR)/mixed/obj/Vjm_mxu_top.mk: $(GATES_DIR)/mixed/rtl.f
$(GATES_DIR)/part/obj/Vjm_mxu_top.mk: $(GATES_DIR)/part/rtl.f

gates_verilator = ulimit -v $$(( $(GATES_VERILATOR_MEMORY) * 1048576 )); \
	$(if $(GATES_LOCK),flock $(GATES_LOCK)) /usr/bin/time -v -o $(GATES_DIR)/$*/verilate-$(1).time \
	$(VERILATOR) --cc $(GATES_VFLAGS) $(2) > $(GATES_DIR)/$*/verilate-$(1).log 2>&1 || \
	{ tail -20 $(GATES_DIR)/$*/verilate-$(1).log; exit 1; }

# Every block is verilated and compiled on its own first, each run being small. Only the
# Verilator run of the design around the blocks is a large job that can be queued alone
$(GATES_DIR)/%/blocks/order.txt: $(GATES_DIR)/%/flat.v dv/gates/blocks.py
	@rm -rf $(GATES_DIR)/$*/blocks $(GATES_DIR)/$*/obj
	@python3 dv/gates/blocks.py --split $(GATES_DIR)/$*/split --obj $(GATES_DIR)/$*/obj \
	  --output $(GATES_DIR)/$*/blocks $(GATES_HIER_BLOCKS)

# The objects are kept when the build stops, so that a second run resumes. Verilator skips
# a block whose inputs and options are unchanged, and make finds its objects up to date
$(GATES_DIR)/%/obj/blocks.done: $(GATES_DIR)/%/blocks/order.txt $(GATES_MODELS)
	@mkdir -p $(GATES_DIR)/$*/obj; for block in $$(cat $<); do \
	  echo "gates-$*: verilate $$block"; \
	  $(call gates_verilator,$$block,--lib-create $$block --top-module $$block \
	    --Mdir $(GATES_DIR)/$*/obj/$$block -f $(GATES_DIR)/$*/blocks/$$block.f $(GATES_MODELS)); \
	  echo "gates-$*: compile $$block"; \
	  /usr/bin/time -v -o $(GATES_DIR)/$*/compile-$$block.time env MAKEFLAGS= $(MAKE) -j$(GATES_TOP_JOBS) \
	    -C $(GATES_DIR)/$*/obj/$$block -f V$$block.mk $(GATES_OPT) > $(GATES_DIR)/$*/compile-$$block.log 2>&1 || \
	    { tail -20 $(GATES_DIR)/$*/compile-$$block.log; exit 1; }; \
	done
	@touch $@

$(GATES_DIR)/%/obj/Vjm_mxu_top.mk: $(GATES_DIR)/%/obj/blocks.done $(TOP_HARNESS_DEPS)
	@echo "gates-$*: verilate $(TOP)"
	@$(call gates_verilator,$(TOP),--exe --top-module $(TOP) $(gates_sources_$*) $(GATES_MODELS) \
	  --Mdir $(GATES_DIR)/$*/obj -o jm_top_tb $(TOP_INCLUDES) -CFLAGS -DJM_BUILD=$(build_value_small) \
	  -LDFLAGS "$$(cat $(GATES_DIR)/$*/blocks/libraries.txt)" $(TOP_HARNESS_SRCS))

$(GATES_DIR)/%/jm_top_tb: $(GATES_DIR)/%/obj/Vjm_mxu_top.mk
	@echo "gates-$*: compile"
	@/usr/bin/time -v -o $(GATES_DIR)/$*/compile.time env MAKEFLAGS= $(MAKE) -j$(GATES_TOP_JOBS) \
	  -C $(GATES_DIR)/$*/obj -f Vjm_mxu_top.mk $(GATES_OPT) > $(GATES_DIR)/$*/compile.log 2>&1 || \
	  { tail -20 $(GATES_DIR)/$*/compile.log; exit 1; }
	@cp $(GATES_DIR)/$*/obj/jm_top_tb $@

# run_top.sh writes a result line for a crash or a time-out too
.PHONY: gates-mixed gates-part gates-need-top gates-need-mixed gates-need-part
gates-need-top gates-need-mixed gates-need-part: gates-need-%:
	$(call gates_need,$(gates_netlists_$*))

gates-top gates-mixed gates-part: gates-%: gates-need-% $(GATES_DIR)/%/jm_top_tb
	@mkdir -p $(GATES_DIR)/$*/dumps
	@$(foreach test,$(GATES_TOP_TESTS),rm -f $(GATES_DIR)/$*/results/$(test).txt; \
	  JM_TEST_TIMEOUT=$(GATES_TIMEOUT) /usr/bin/time -v -o $(GATES_DIR)/$*/run-$(test).time \
	  $(TOP_RUN) test small $(GATES_DIR)/$* $(TOP_KNOWN) $(test) $(call top_seed,small,$(test));)
	@failed=0; for test in $(GATES_TOP_TESTS); do grep -s '^PASS ' $(GATES_DIR)/$*/results/$$test.txt \
	  > /dev/null || { echo "gates-$*: $$test did not pass"; failed=1; }; done; [ $$failed -eq 0 ]
