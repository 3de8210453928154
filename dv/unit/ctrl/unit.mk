CTRL_SEEDS := 1 29 4711
COVERAGE_FILES += $(foreach build,$(BUILDS),$(foreach seed,$(CTRL_SEEDS),$(BUILD_DIR)/unit-ctrl-$(build)/run-$(seed).dat))
CTRL_TB_DIR := dv/unit/ctrl
CTRL_SOURCES := rtl/jm_pkg.sv rtl/common/jm_fifo.sv -f rtl/regs/regs.f -f rtl/cmd/cmd.f \
	-f rtl/sb/sb.f -f rtl/axi/axi.f dv/sva/jm_fifo_chk.sv dv/sva/jm_fifo_bind.sv -f dv/sva/ctrl.f \
	-f dv/sva/sb.f \
	$(CTRL_TB_DIR)/jm_ctrl_tb_mem.sv $(CTRL_TB_DIR)/jm_ctrl_tb_engines.sv $(CTRL_TB_DIR)/jm_ctrl_tb_engine.sv \
	$(CTRL_TB_DIR)/jm_ctrl_tb.sv
CTRL_DEPS := $(wildcard rtl/*.sv rtl/*/* dv/sva/* $(CTRL_TB_DIR)/*)

# The testbench is compiled at -Og as one C++ file. Its build took about 2.5 times as long at -O1
# as at -O0, and at -O0 its three small-build seeds took 38 CPU seconds against 8 at -Og (commit
# 187d5e2). The mutant copies build it split at -O1 (CTRL_OPT_FLAGS empty), because their
# compiler cache then holds most of its objects and a hanging mutant reaches the watchdog sooner.
CTRL_OPT_FLAGS := -MAKEFLAGS OPT_FAST=-Og $(VERILATOR_ONE_FILE)

.PHONY: test-ctrl test-ctrl-large test-ctrl-small build-ctrl
UNIT_TESTS += test-ctrl

test-ctrl: $(foreach build,$(BUILDS),test-ctrl-$(build))

build-ctrl: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-ctrl-$(build)/Vjm_ctrl_tb)

$(BUILD_DIR)/unit-ctrl-%/Vjm_ctrl_tb: $(CTRL_DEPS)
	@mkdir -p $(@D)
	@echo "build ctrl $*"
	@$(VERILATOR) --binary --timing $(VERILATOR_SIM_FLAGS) $(CTRL_OPT_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	  -I$(CTRL_TB_DIR) --Mdir $(@D) --top-module jm_ctrl_tb -GBUILD=$(build_value_$*) \
	  $(CTRL_SOURCES) > $(@D).log 2>&1 || { tail -20 $(@D).log; exit 1; }

test-ctrl-large test-ctrl-small: test-ctrl-%: $(BUILD_DIR)/unit-ctrl-%/Vjm_ctrl_tb
	@for seed in $(CTRL_SEEDS); do \
	  echo "run ctrl $* seed $$seed"; \
	  $< +seed=$$seed $(call unit_random_start,$$seed) +verilator+coverage+file+$(<D)/run-$$seed.dat \
	    > $(<D)/run-$$seed.log 2>&1 || \
	    { grep -m20 -E 'FAIL|Error' $(<D)/run-$$seed.log; exit 1; }; \
	  grep -E "^(PASS|FAIL)" $(<D)/run-$$seed.log; \
	done
