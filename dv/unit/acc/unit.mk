# accumulator, FP32 adder and post-processor drain path, both builds

UNIT_TESTS += test-acc

ACC_UNIT_DIR := dv/unit/acc
ACC_UNIT_SOURCES := rtl/jm_pkg.sv rtl/common/jm_fifo.sv -f rtl/acc/acc.f -f rtl/sfu/sfu.f -f rtl/vpu/vpu.f \
	-f dv/models/acc_models.f dv/sva/jm_fifo_chk.sv dv/sva/jm_fifo_bind.sv -f dv/sva/acc.f \
	$(ACC_UNIT_DIR)/tb_acc.sv $(ACC_UNIT_DIR)/jm_acc_ref.cpp
ACC_UNIT_DEPS := $(wildcard rtl/acc/* rtl/sfu/* rtl/vpu/* dv/sva/jm_acc* dv/sva/jm_vpu* dv/sva/acc.f \
	dv/models/fakeregfile_128x64.sv dv/models/acc_models.f $(ACC_UNIT_DIR)/*) \
	rtl/jm_pkg.sv rtl/common/jm_fifo.sv rtl/common/jm_ram_1r1w.sv rtl/common/jm_lzc.sv \
	rtl/common/jm_valid_pipe.sv rtl/common/jm_fp32_add.sv
ACC_SEEDS_large := 1 2
ACC_SEEDS_small := 1 2 3 4
COVERAGE_FILES += $(BUILD_DIR)/unit-acc-fp32/run.dat \
	$(foreach build,$(BUILDS),$(foreach seed,$(ACC_SEEDS_$(build)),$(BUILD_DIR)/unit-acc-$(build)/seed$(seed).dat))

$(BUILD_DIR)/unit-acc-fp32/Vtb_fp32_add: rtl/common/jm_lzc.sv rtl/common/jm_valid_pipe.sv \
		rtl/common/jm_fp32_add.sv $(ACC_UNIT_DIR)/tb_fp32_add.sv \
		$(ACC_UNIT_DIR)/jm_acc_ref.cpp
	@mkdir -p $(@D)
	@echo "test-acc fp32: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing -Wno-fatal --top-module tb_fp32_add \
	  -Mdir $(@D) -o Vtb_fp32_add $^ > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(BUILD_DIR)/unit-acc-large/Vtb_acc $(BUILD_DIR)/unit-acc-small/Vtb_acc: \
		$(BUILD_DIR)/unit-acc-%/Vtb_acc: $(ACC_UNIT_DEPS)
	@mkdir -p $(@D)
	@echo "test-acc $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing -Wno-fatal --top-module tb_acc \
	  -GBUILD=$(build_value_$*) -Mdir $(@D) -o Vtb_acc $(ACC_UNIT_SOURCES) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-acc build-acc
build-acc: $(BUILD_DIR)/unit-acc-fp32/Vtb_fp32_add $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-acc-$(build)/Vtb_acc)

test-acc: $(BUILD_DIR)/unit-acc-fp32/Vtb_fp32_add $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-acc-$(build)/Vtb_acc)
	@status=0; \
	$(BUILD_DIR)/unit-acc-fp32/Vtb_fp32_add $(call unit_random_start,1) \
	  +verilator+coverage+file+$(BUILD_DIR)/unit-acc-fp32/run.dat \
	  > $(BUILD_DIR)/unit-acc-fp32/run.log 2>&1 || status=1; \
	grep -E "^(ERROR|tb_|%Error|%Fatal|\[)" $(BUILD_DIR)/unit-acc-fp32/run.log | head -n 30; \
	$(call unit_fail_fast,status); \
	$(foreach build,$(BUILDS), \
	  for seed in $(ACC_SEEDS_$(build)); do \
	    echo "test-acc $(build): seed $$seed"; \
	    $(BUILD_DIR)/unit-acc-$(build)/Vtb_acc +seed=$$seed $(call unit_random_start,$$seed) \
	      +verilator+coverage+file+$(BUILD_DIR)/unit-acc-$(build)/seed$$seed.dat \
	      > $(BUILD_DIR)/unit-acc-$(build)/seed$$seed.log 2>&1 || status=1; \
	    grep -E "^(ERROR|tb_|%Error|%Fatal|\[)" $(BUILD_DIR)/unit-acc-$(build)/seed$$seed.log \
	      | head -n 30; \
	    $(call unit_fail_fast,status); \
	  done;) \
	exit $$status
