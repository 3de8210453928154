# post-processor: FP32 multiplier, conversion lane, row reduction and post-process commands

UNIT_TESTS += test-vpu

VPU_UNIT_DIR := dv/unit/vpu

$(BUILD_DIR)/unit-vpu-mul/Vtb_fp32_mul: rtl/jm_pkg.sv rtl/common/jm_lzc.sv rtl/common/jm_valid_pipe.sv \
		rtl/common/jm_fp32_mul.sv \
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

VPU_REDUCE_SOURCES := rtl/jm_pkg.sv rtl/common/jm_lzc.sv rtl/common/jm_valid_pipe.sv \
	rtl/common/jm_fp32_add.sv rtl/vpu/jm_vpu_pipe.sv \
	rtl/vpu/jm_vpu_delay.sv rtl/vpu/jm_vpu_combine.sv rtl/vpu/jm_vpu_pair.sv rtl/vpu/jm_vpu_reduce.sv \
	$(VPU_UNIT_DIR)/tb_reduce.sv $(VPU_UNIT_DIR)/jm_vpu_ref.cpp
vpu_lanes_large := 16
vpu_lanes_small := 4

$(BUILD_DIR)/unit-vpu-reduce-large/Vtb_reduce $(BUILD_DIR)/unit-vpu-reduce-small/Vtb_reduce: \
		$(BUILD_DIR)/unit-vpu-reduce-%/Vtb_reduce: $(VPU_REDUCE_SOURCES)
	@mkdir -p $(@D)
	@echo "test-vpu reduction $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VERILATOR_ONE_FILE) --binary --timing -Wno-fatal --top-module tb_reduce \
	  -GLANES=$(vpu_lanes_$*) -Mdir $(@D) -o Vtb_reduce $(VPU_REDUCE_SOURCES) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

# post-process commands on the whole unit against the reference model

# The post-process testbench is compiled at -O0 as one C++ file, because its builds cost far
# more than its seeds. The mutant copies build it split at -O1 (VPU_PP_OPT_FLAGS empty), so
# that they share the objects of unchanged files and a mutant that hangs reaches the watchdog
# sooner. The binaries do not depend on these flags, so a changed setting is rebuilt only in a
# fresh tree such as that of .ci/run.
VPU_PP_OPT_FLAGS := -MAKEFLAGS OPT_FAST=-O0 $(VERILATOR_ONE_FILE)
VPU_PP_SOURCES := rtl/jm_pkg.sv rtl/common/jm_fifo.sv -f rtl/acc/acc.f -f rtl/sfu/sfu.f -f rtl/vpu/vpu.f \
	-f dv/models/acc_models.f dv/sva/jm_fifo_chk.sv dv/sva/jm_fifo_bind.sv dv/sva/jm_vpu_chk.sv \
	dv/sva/jm_vpu_out_chk.sv dv/sva/jm_vpu_src_chk.sv dv/sva/jm_vpu_bind.sv $(VPU_UNIT_DIR)/tb_vpu.sv $(VPU_UNIT_DIR)/jm_vpu_pp_ref.cpp \
	$(filter-out %_selftest.cpp,$(wildcard dv/model/*.cpp))
VPU_PP_DEPS := $(wildcard rtl/common/* rtl/acc/* rtl/sfu/* rtl/vpu/* dv/sva/jm_vpu* dv/model/*) \
	rtl/jm_pkg.sv $(VPU_UNIT_DIR)/tb_vpu.sv $(VPU_UNIT_DIR)/jm_vpu_pp_ref.cpp
VPU_PP_SEEDS_large := 1
VPU_PP_SEEDS_small := 1 2 3
COVERAGE_FILES += $(BUILD_DIR)/unit-vpu-mul/run.dat $(BUILD_DIR)/unit-vpu-cvt/run.dat \
	$(foreach build,$(BUILDS),$(BUILD_DIR)/unit-vpu-reduce-$(build)/run.dat \
	  $(foreach seed,$(VPU_PP_SEEDS_$(build)),$(BUILD_DIR)/unit-vpu-pp-$(build)/seed$(seed).dat))

$(BUILD_DIR)/unit-vpu-pp-large/Vtb_vpu $(BUILD_DIR)/unit-vpu-pp-small/Vtb_vpu: \
		$(BUILD_DIR)/unit-vpu-pp-%/Vtb_vpu: $(VPU_PP_DEPS)
	@mkdir -p $(@D)
	@echo "test-vpu post-process $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VPU_PP_OPT_FLAGS) --binary --timing -Wno-fatal --top-module tb_vpu \
	  -GBUILD=$(build_value_$*) -CFLAGS -I$(abspath dv/model) -Mdir $(@D) -o Vtb_vpu $(VPU_PP_SOURCES) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# post-process rates against the real scratchpad, one seed per build
VPU_SPAD_SOURCES := rtl/jm_pkg.sv rtl/common/jm_fifo.sv -f rtl/acc/acc.f -f rtl/sfu/sfu.f -f rtl/vpu/vpu.f \
	-f rtl/spad/spad.f -f dv/models/models.f dv/sva/jm_fifo_chk.sv dv/sva/jm_fifo_bind.sv \
	dv/sva/jm_vpu_chk.sv dv/sva/jm_vpu_out_chk.sv dv/sva/jm_vpu_src_chk.sv dv/sva/jm_vpu_bind.sv \
	-f dv/sva/spad.f $(VPU_UNIT_DIR)/tb_vpu_spad.sv $(VPU_UNIT_DIR)/jm_vpu_pp_ref.cpp \
	$(filter-out %_selftest.cpp,$(wildcard dv/model/*.cpp))
VPU_SPAD_DEPS := $(VPU_PP_DEPS) $(wildcard rtl/spad/* dv/sva/jm_spad*) $(VPU_UNIT_DIR)/tb_vpu_spad.sv
COVERAGE_FILES += $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-vpu-spad-$(build)/seed1.dat)

$(BUILD_DIR)/unit-vpu-spad-large/Vtb_vpu_spad $(BUILD_DIR)/unit-vpu-spad-small/Vtb_vpu_spad: \
		$(BUILD_DIR)/unit-vpu-spad-%/Vtb_vpu_spad: $(VPU_SPAD_DEPS)
	@mkdir -p $(@D)
	@echo "test-vpu post-process with the scratchpad $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VPU_PP_OPT_FLAGS) --binary --timing -Wno-fatal \
	  --top-module tb_vpu_spad -GBUILD=$(build_value_$*) -CFLAGS -I$(abspath dv/model) -Mdir $(@D) \
	  -o Vtb_vpu_spad $(VPU_SPAD_SOURCES) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-vpu build-vpu
VPU_BINARIES := $(BUILD_DIR)/unit-vpu-mul/Vtb_fp32_mul $(BUILD_DIR)/unit-vpu-cvt/Vtb_cvt \
	$(foreach build,$(BUILDS),$(BUILD_DIR)/unit-vpu-reduce-$(build)/Vtb_reduce) \
	$(foreach build,$(BUILDS),$(BUILD_DIR)/unit-vpu-pp-$(build)/Vtb_vpu)

build-vpu: $(VPU_BINARIES)

test-vpu: $(VPU_BINARIES)
	@status=0; \
	$(BUILD_DIR)/unit-vpu-mul/Vtb_fp32_mul $(call unit_random_start,1) \
	  +verilator+coverage+file+$(BUILD_DIR)/unit-vpu-mul/run.dat \
	  > $(BUILD_DIR)/unit-vpu-mul/run.log 2>&1 || status=1; \
	grep -E "^(ERROR|tb_|%Error|%Fatal)" $(BUILD_DIR)/unit-vpu-mul/run.log | head -n 30; \
	$(call unit_fail_fast,status); \
	$(BUILD_DIR)/unit-vpu-cvt/Vtb_cvt $(call unit_random_start,1) \
	  +verilator+coverage+file+$(BUILD_DIR)/unit-vpu-cvt/run.dat > $(BUILD_DIR)/unit-vpu-cvt/run.log 2>&1 || status=1; \
	grep -E "^(ERROR|tb_|%Error|%Fatal)" $(BUILD_DIR)/unit-vpu-cvt/run.log | head -n 30; \
	$(call unit_fail_fast,status); \
	$(foreach build,$(BUILDS), \
	  $(BUILD_DIR)/unit-vpu-reduce-$(build)/Vtb_reduce $(call unit_random_start,1) \
	    +verilator+coverage+file+$(BUILD_DIR)/unit-vpu-reduce-$(build)/run.dat \
	    > $(BUILD_DIR)/unit-vpu-reduce-$(build)/run.log 2>&1 \
	    || status=1; \
	  grep -E "^(ERROR|tb_|%Error|%Fatal)" $(BUILD_DIR)/unit-vpu-reduce-$(build)/run.log | head -n 30; \
	  $(call unit_fail_fast,status);) \
	$(foreach build,$(BUILDS), \
	  for seed in $(VPU_PP_SEEDS_$(build)); do \
	    $(BUILD_DIR)/unit-vpu-pp-$(build)/Vtb_vpu +seed=$$seed $(call unit_random_start,$$seed) \
	      +verilator+coverage+file+$(BUILD_DIR)/unit-vpu-pp-$(build)/seed$$seed.dat \
	      > $(BUILD_DIR)/unit-vpu-pp-$(build)/seed$$seed.log 2>&1 || status=1; \
	    grep -E "^(ERROR|tb_|%Error|%Fatal)" $(BUILD_DIR)/unit-vpu-pp-$(build)/seed$$seed.log | head -n 30; \
	    $(call unit_fail_fast,status); \
	  done;) \
	exit $$status

# The rates against the real scratchpad are a target of their own, so that the mutant copies
# of the post-processor, whose rows name test-vpu, do not build and run this testbench.
UNIT_TESTS += test-vpu-rate
VPU_RATE_BINARIES := $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-vpu-spad-$(build)/Vtb_vpu_spad)

.PHONY: test-vpu-rate build-vpu-rate
build-vpu-rate: $(VPU_RATE_BINARIES)

test-vpu-rate: $(VPU_RATE_BINARIES)
	@status=0; \
	$(foreach build,$(BUILDS), \
	  $(BUILD_DIR)/unit-vpu-spad-$(build)/Vtb_vpu_spad +seed=1 $(call unit_random_start,1) \
	    +verilator+coverage+file+$(BUILD_DIR)/unit-vpu-spad-$(build)/seed1.dat \
	    > $(BUILD_DIR)/unit-vpu-spad-$(build)/seed1.log 2>&1 || status=1; \
	  grep -E "^(ERROR|tb_|%Error|%Fatal)" $(BUILD_DIR)/unit-vpu-spad-$(build)/seed1.log | head -n 30; \
	  $(call unit_fail_fast,status);) \
	exit $$status
