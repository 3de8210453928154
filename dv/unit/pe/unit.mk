# PE unit test against a lane model, both builds

UNIT_TESTS += test-pe

PE_SEEDS := 1 2 3
COVERAGE_FILES += $(foreach build,$(BUILDS),$(foreach seed,$(PE_SEEDS),$(BUILD_DIR)/unit-pe-$(build)/seed$(seed).dat))
PE_SRC := rtl/jm_pkg.sv rtl/array/jm_array_pkg.sv rtl/array/jm_pe_decode.sv \
	rtl/array/jm_pe_decode_fp4.sv rtl/array/jm_prefix_add.sv rtl/array/jm_pe.sv dv/unit/pe/tb_lane_pkg.sv dv/unit/pe/tb_pe.sv

.PHONY: test-pe test-pe-large test-pe-small build-pe

test-pe: test-pe-large test-pe-small

build-pe: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-pe-$(build)/Vtb_pe)

$(BUILD_DIR)/unit-pe-large/Vtb_pe $(BUILD_DIR)/unit-pe-small/Vtb_pe: $(BUILD_DIR)/unit-pe-%/Vtb_pe: verilator-force
	@mkdir -p $(@D)
	@echo "test-pe $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VERILATOR_ONE_FILE) --binary -Wno-fatal --top-module tb_pe \
	  -GBUILD=$(build_value_$*) --Mdir $(@D) -o Vtb_pe $(PE_SRC) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

test-pe-large test-pe-small: test-pe-%: $(BUILD_DIR)/unit-pe-%/Vtb_pe
	@status=0; \
	for seed in $(PE_SEEDS); do \
	  echo "test-pe $*: seed $$seed"; \
	  $(BUILD_DIR)/unit-pe-$*/Vtb_pe $(call unit_random_start,$$seed) +verilator+coverage+file+$(BUILD_DIR)/unit-pe-$*/seed$$seed.dat \
	    > $(BUILD_DIR)/unit-pe-$*/seed$$seed.log 2>&1 || status=1; \
	  grep -E "^(ERROR|PASS|FAIL|  |%Error)" $(BUILD_DIR)/unit-pe-$*/seed$$seed.log | head -n 30; \
	  $(call unit_fail_fast,status); \
	done; \
	exit $$status
