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
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_dma -GBUILD=$(build_value_$*) $(dma_define_$*) \
	  -Mdir $(@D) -o Vtb_dma $(DMA_UNIT_SOURCES) $(DMA_UNIT_DIR)/tb_dma.cpp > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

.PHONY: test-dma
test-dma: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-dma-$(build)/Vtb_dma)
	@status=0; \
	for build in $(BUILDS); do \
	  for seed in $(DMA_UNIT_SEEDS); do \
	    echo "test-dma $$build seed $$seed"; \
	    $(BUILD_DIR)/unit-dma-$$build/Vtb_dma +seed=$$seed \
	      +verilator+coverage+file+$(BUILD_DIR)/unit-dma-$$build/seed$$seed.dat > $(BUILD_DIR)/unit-dma-$$build/seed$$seed.log 2>&1 \
	      || status=1; \
	    grep -E "^(ERROR|%Error|%Fatal|dma )" $(BUILD_DIR)/unit-dma-$$build/seed$$seed.log | head -n 60; \
	  done; \
	done; \
	exit $$status

# completion order, abort and the sequencer turn of jm_dma with engine stand-ins, a bounded proof
DMA_FORMAL_TASKS := order cover
DMA_FORMAL_ORDER_DEPTH = $(shell sed -n "s/^order: depth //p" $(DMA_UNIT_DIR)/formal/dma.sby)

.PHONY: formal-dma
formal-dma:
	@mkdir -p $(BUILD_DIR)/unit-dma-formal
	@for task in $(DMA_FORMAL_TASKS); do \
	  rm -rf $(CURDIR)/$(BUILD_DIR)/unit-dma-formal/$$task; \
	  (cd $(DMA_UNIT_DIR)/formal && sby -f dma.sby -d $(CURDIR)/$(BUILD_DIR)/unit-dma-formal/$$task $$task) \
	    > $(BUILD_DIR)/unit-dma-formal/$$task.log 2>&1 || { tail -n 20 $(BUILD_DIR)/unit-dma-formal/$$task.log; exit 1; }; \
	  grep -q "DONE (PASS" $(BUILD_DIR)/unit-dma-formal/$$task.log || { tail -n 20 $(BUILD_DIR)/unit-dma-formal/$$task.log; exit 1; }; \
	  case $$task in \
	    order) echo "formal-dma order: bounded proof, depth $(DMA_FORMAL_ORDER_DEPTH) cycles";; \
	    cover) echo "formal-dma cover: every cover reached";; \
	  esac; \
	  grep -E "summary: (engine|Elapsed clock)|DONE" $(BUILD_DIR)/unit-dma-formal/$$task.log; \
	done
