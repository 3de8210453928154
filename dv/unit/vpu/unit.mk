# post-processor: FP32 multiplier and conversion lane

UNIT_TESTS += test-vpu

VPU_UNIT_DIR := dv/unit/vpu

$(BUILD_DIR)/unit-vpu-mul/Vtb_fp32_mul: rtl/jm_pkg.sv rtl/common/jm_fp32_mul.sv \
		$(VPU_UNIT_DIR)/tb_fp32_mul.sv $(VPU_UNIT_DIR)/jm_vpu_ref.cpp
	@mkdir -p $(@D)
	@echo "test-vpu fp32 multiply: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing -Wno-fatal --top-module tb_fp32_mul \
	  -Mdir $(@D) -o Vtb_fp32_mul $^ > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(BUILD_DIR)/unit-vpu-cvt/Vtb_cvt: rtl/jm_pkg.sv rtl/vpu/jm_vpu_tofp.sv rtl/vpu/jm_vpu_cvt.sv \
		$(VPU_UNIT_DIR)/tb_cvt.sv $(VPU_UNIT_DIR)/jm_vpu_ref.cpp
	@mkdir -p $(@D)
	@echo "test-vpu conversion lane: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing -Wno-fatal --top-module tb_cvt \
	  -Mdir $(@D) -o Vtb_cvt $^ > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-vpu
test-vpu: $(BUILD_DIR)/unit-vpu-mul/Vtb_fp32_mul $(BUILD_DIR)/unit-vpu-cvt/Vtb_cvt
	@status=0; \
	$(BUILD_DIR)/unit-vpu-mul/Vtb_fp32_mul > $(BUILD_DIR)/unit-vpu-mul/run.log 2>&1 || status=1; \
	grep -E "^(ERROR|tb_|%Error|%Fatal)" $(BUILD_DIR)/unit-vpu-mul/run.log | head -n 30; \
	$(BUILD_DIR)/unit-vpu-cvt/Vtb_cvt > $(BUILD_DIR)/unit-vpu-cvt/run.log 2>&1 || status=1; \
	grep -E "^(ERROR|tb_|%Error|%Fatal)" $(BUILD_DIR)/unit-vpu-cvt/run.log | head -n 30; \
	exit $$status
