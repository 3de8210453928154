UNIT_TESTS += test-spad

# jm_pkg has a struct field named abort
SPAD_UNIT_WAIVERS := -Wno-SYMRSVDWORD
SPAD_UNIT_SEEDS := 1 2 3
SPAD_UNIT_FILES := rtl/jm_pkg.sv -f rtl/spad/spad.f -f dv/models/spad_models.f -f dv/sva/spad.f \
	dv/unit/spad/tb_spad.sv dv/unit/spad/tb_main.cpp
SPAD_RAM_SHAPES := 70x600 512x1024
SPAD_RAM_FILES := rtl/spad/jm_ram_sp.sv -f dv/models/spad_models.f \
	dv/unit/spad/tb_ram_sp.sv dv/unit/spad/tb_main.cpp
COVERAGE_FILES += $(foreach shape,$(SPAD_RAM_SHAPES),$(BUILD_DIR)/unit-spad-ram/$(shape)/seed1.dat) \
	$(foreach build,$(BUILDS),$(foreach seed,$(SPAD_UNIT_SEEDS),$(BUILD_DIR)/unit-spad-$(build)/seed$(seed).dat))
SPAD_UNIT_DEPS := $(wildcard rtl/jm_pkg.sv rtl/spad/* dv/models/* dv/sva/* dv/unit/spad/*)

.PHONY: test-spad build-spad $(foreach shape,$(SPAD_RAM_SHAPES),test-spad-ram-$(shape)) \
	$(foreach build,$(BUILDS),test-spad-$(build))

test-spad: $(foreach shape,$(SPAD_RAM_SHAPES),test-spad-ram-$(shape)) \
	$(foreach build,$(BUILDS),test-spad-$(build))

build-spad: $(foreach shape,$(SPAD_RAM_SHAPES),$(BUILD_DIR)/unit-spad-ram/$(shape)/obj/Vtb) \
	$(foreach build,$(BUILDS),$(BUILD_DIR)/unit-spad-$(build)/obj/Vtb)

$(foreach shape,$(SPAD_RAM_SHAPES),$(BUILD_DIR)/unit-spad-ram/$(shape)/obj/Vtb): \
		$(BUILD_DIR)/unit-spad-ram/%/obj/Vtb: $(SPAD_UNIT_DEPS)
	@mkdir -p $(@D)
	@echo "jm_ram_sp $*: build"
	@shape=$*; \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --cc --exe --build --prefix Vtb --top-module tb_ram_sp \
	  -GWIDTH=$${shape%x*} -GDEPTH=$${shape#*x} -Mdir $(@D) -o Vtb \
	  $(SPAD_RAM_FILES) > $(@D)/../build.log 2>&1 || { cat $(@D)/../build.log; exit 1; }

$(foreach shape,$(SPAD_RAM_SHAPES),test-spad-ram-$(shape)): test-spad-ram-%: \
		$(BUILD_DIR)/unit-spad-ram/%/obj/Vtb
	@echo "jm_ram_sp $*: seed 1"
	@log=$(BUILD_DIR)/unit-spad-ram/$*/seed1.log; \
	if $< $(call unit_random_start,1) +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1; then \
	  tail -n 3 $$log; \
	else \
	  tail -n 30 $$log; \
	  echo "jm_ram_sp $*: seed 1 FAILED"; \
	  exit 1; \
	fi

$(BUILD_DIR)/unit-spad-large/obj/Vtb $(BUILD_DIR)/unit-spad-small/obj/Vtb: \
		$(BUILD_DIR)/unit-spad-%/obj/Vtb: $(SPAD_UNIT_DEPS)
	@mkdir -p $(@D)
	@echo "spad $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VERILATOR_ONE_FILE) --cc --exe --build --prefix Vtb $(SPAD_UNIT_WAIVERS) \
	  --top-module tb_spad -GBUILD=$(build_value_$*) -Mdir $(@D) -o Vtb \
	  $(SPAD_UNIT_FILES) > $(@D)/../build.log 2>&1 || { cat $(@D)/../build.log; exit 1; }

test-spad-large test-spad-small: test-spad-%: $(BUILD_DIR)/unit-spad-%/obj/Vtb
	@failed=0; \
	for seed in $(SPAD_UNIT_SEEDS); do \
	  echo "spad $*: seed $$seed"; \
	  log=$(BUILD_DIR)/unit-spad-$*/seed$$seed.log; \
	  if $< $(call unit_random_start,$$seed) +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1; then \
	    tail -n 16 $$log; \
	  else \
	    tail -n 30 $$log; \
	    echo "spad $*: seed $$seed FAILED"; \
	    failed=$$((failed + 1)); \
	  fi; \
	  $(call unit_fail_fast,failed); \
	done; \
	echo "spad $*: $$failed failed runs"; \
	test $$failed -eq 0
