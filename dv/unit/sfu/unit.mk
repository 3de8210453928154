# special-function unit against its C++ model, both lane counts, and its accuracy sweep

UNIT_TESTS += test-sfu sfu-accuracy

SFU_UNIT_DIR := dv/unit/sfu
SFU_UNIT_SOURCES := rtl/jm_pkg.sv -f rtl/sfu/sfu.f -f dv/sva/sfu.f $(SFU_UNIT_DIR)/tb_sfu.sv \
	$(SFU_UNIT_DIR)/tb_sfu.cpp dv/model/jm_sfu_model.cpp
SFU_UNIT_DEPS := $(wildcard rtl/sfu/* $(SFU_UNIT_DIR)/* dv/sva/jm_sfu*) rtl/jm_pkg.sv dv/sva/sfu.f \
	dv/model/jm_sfu_model.cpp dv/model/jm_sfu_model.h
SFU_LANES_large := 16
SFU_LANES_small := 4
SFU_SEEDS := 1 2 3
SFU_CYCLES_large := 20000
SFU_CYCLES_small := 50000
COVERAGE_FILES += $(foreach build,$(BUILDS),\
	$(foreach seed,$(SFU_SEEDS),$(BUILD_DIR)/unit-sfu-$(build)/random-$(seed).dat) $(BUILD_DIR)/unit-sfu-$(build)/dr6-1.dat)

$(BUILD_DIR)/unit-sfu-large/Vtb_sfu $(BUILD_DIR)/unit-sfu-small/Vtb_sfu: \
		$(BUILD_DIR)/unit-sfu-%/Vtb_sfu: $(SFU_UNIT_DEPS)
	@mkdir -p $(@D)
	@echo "test-sfu $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --cc --exe --build -Wno-fatal --top-module tb_sfu \
	  -GLANES=$(SFU_LANES_$*) -CFLAGS -DTB_LANES=$(SFU_LANES_$*) -CFLAGS -I$(CURDIR)/dv/model \
	  -Mdir $(@D)/obj -o $(CURDIR)/$@ $(SFU_UNIT_SOURCES) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-sfu build-sfu
build-sfu: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-sfu-$(build)/Vtb_sfu)

test-sfu: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-sfu-$(build)/Vtb_sfu)
	@status=0; \
	$(foreach build,$(BUILDS), \
	  for run in $(foreach seed,$(SFU_SEEDS),random:$(seed)) dr6:1; do \
	    test=$${run%:*}; seed=$${run#*:}; \
	    log=$(BUILD_DIR)/unit-sfu-$(build)/$$test-$$seed.log; \
	    echo "test-sfu $(build): $$test seed $$seed"; \
	    $(BUILD_DIR)/unit-sfu-$(build)/Vtb_sfu +test=$$test +seed=$$seed $(call unit_random_start,$$seed) \
	      +verilator+coverage+file+$${log%.log}.dat \
	      +cycles=$(SFU_CYCLES_$(build)) > $$log 2>&1 || status=1; \
	    grep -E "^(ERROR|tb_sfu|%Error|%Fatal)" $$log | head -n 30; \
	    $(call unit_fail_fast,status); \
	  done;) \
	exit $$status

$(BUILD_DIR)/unit-sfu-sweep/sfu_sweep: $(SFU_UNIT_DIR)/sfu_sweep.cpp dv/model/jm_sfu_model.cpp \
		dv/model/jm_sfu_model.h
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o $@ $(SFU_UNIT_DIR)/sfu_sweep.cpp dv/model/jm_sfu_model.cpp

.PHONY: sfu-accuracy
sfu-accuracy: $(BUILD_DIR)/unit-sfu-sweep/sfu_sweep $(PYTHON_DEPS)
	$(PYTHON) dv/py/sfu_accuracy.py --model $(BUILD_DIR)/unit-sfu-sweep/sfu_sweep --points 1000000
