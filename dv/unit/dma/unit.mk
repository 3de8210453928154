# DMA unit testbench, both builds

UNIT_TESTS += test-dma

DMA_UNIT_DIR := dv/unit/dma
DMA_UNIT_SOURCES := rtl/jm_pkg.sv rtl/common/jm_fifo.sv dv/sva/jm_fifo_chk.sv dv/sva/jm_fifo_bind.sv \
	-f rtl/dma/dma.f -f dv/sva/dma.f $(DMA_UNIT_DIR)/tb_dma.sv
DMA_UNIT_DEPS := $(wildcard rtl/dma/*.sv dv/sva/jm_dma*.sv $(DMA_UNIT_DIR)/*) rtl/jm_pkg.sv rtl/common/jm_fifo.sv
DMA_UNIT_SEEDS ?= 1 2 3
COVERAGE_FILES += $(foreach build,$(BUILDS),$(foreach seed,$(DMA_UNIT_SEEDS),\
	$(BUILD_DIR)/unit-dma-$(build)/seed$(seed).dat $(BUILD_DIR)/unit-dma-$(build)/seed$(seed)-rate.dat))

dma_define_large :=
dma_define_small := -CFLAGS -DJM_BUILD_SMALL

$(BUILD_DIR)/unit-dma-%/Vtb_dma: $(DMA_UNIT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) $(VERILATOR_ONE_FILE) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_dma -GBUILD=$(build_value_$*) $(dma_define_$*) \
	  -Mdir $(@D) -o Vtb_dma $(DMA_UNIT_SOURCES) $(DMA_UNIT_DIR)/tb_dma.cpp > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

.PHONY: test-dma build-dma
build-dma: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-dma-$(build)/Vtb_dma)

test-dma: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-dma-$(build)/Vtb_dma)
	@status=0; \
	for build in $(BUILDS); do \
	  for seed in $(DMA_UNIT_SEEDS); do \
	    echo "test-dma $$build seed $$seed"; \
	    $(BUILD_DIR)/unit-dma-$$build/Vtb_dma +seed=$$seed $(call unit_random_start,$$seed) \
	      +verilator+coverage+file+$(BUILD_DIR)/unit-dma-$$build/seed$$seed.dat > $(BUILD_DIR)/unit-dma-$$build/seed$$seed.log 2>&1 \
	      || status=1; \
	    grep -E "^(ERROR|%Error|%Fatal|dma )" $(BUILD_DIR)/unit-dma-$$build/seed$$seed.log | head -n 60; \
	    $(call unit_fail_fast,status); \
	  done; \
	done; \
	exit $$status
