# sequencer against DMA, feeder, accumulator and post-processor stubs, both builds

UNIT_TESTS += test-seq

SEQ_UNIT_DIR := dv/unit/seq
SEQ_UNIT_SOURCES := rtl/jm_pkg.sv rtl/common/jm_fifo.sv -f rtl/seq/seq.f dv/sva/jm_fifo_chk.sv \
	dv/sva/jm_fifo_bind.sv dv/sva/jm_seq_dma_chk.sv dv/sva/jm_seq_bind.sv $(SEQ_UNIT_DIR)/tb_seq.sv
SEQ_UNIT_DEPS := $(wildcard rtl/seq/* dv/sva/jm_seq* $(SEQ_UNIT_DIR)/*) rtl/jm_pkg.sv \
	rtl/common/jm_fifo.sv dv/sva/jm_fifo_chk.sv dv/sva/jm_fifo_bind.sv
SEQ_SEEDS := 1 2 3 4

# The testbench's initial block becomes coroutines of up to 190,000 lines, which dominate the
# build, so make test compiles the small build at -O0. The large build stays at -O1, because its
# four seeds took 102 CPU seconds at -O0 against 11, more than the build saves. The mutant
# copies build the small testbench at -O1 (SEQ_OPT_FLAGS empty), because a mutant whose seeds
# run on to the watchdog after a late failure took about 800 CPU seconds at -O0 against 263.
SEQ_OPT_FLAGS := -MAKEFLAGS OPT_FAST=-O0
seq_opt_flags_small = $(SEQ_OPT_FLAGS)
seq_opt_flags_large :=
COVERAGE_FILES += $(foreach build,$(BUILDS),$(foreach seed,$(SEQ_SEEDS),$(BUILD_DIR)/unit-seq-$(build)/seed$(seed).dat))

$(BUILD_DIR)/unit-seq-large/Vtb_seq $(BUILD_DIR)/unit-seq-small/Vtb_seq: \
		$(BUILD_DIR)/unit-seq-%/Vtb_seq: $(SEQ_UNIT_DEPS)
	@mkdir -p $(@D)
	@echo "test-seq $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(seq_opt_flags_$*) --binary --timing -Wno-fatal --top-module tb_seq \
	  -GBUILD=$(build_value_$*) -Mdir $(@D) -o Vtb_seq $(SEQ_UNIT_SOURCES) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-seq build-seq
build-seq: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-seq-$(build)/Vtb_seq)

test-seq: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-seq-$(build)/Vtb_seq)
	@status=0; \
	$(foreach build,$(BUILDS), \
	  for seed in $(SEQ_SEEDS); do \
	    echo "test-seq $(build): seed $$seed"; \
	    $(BUILD_DIR)/unit-seq-$(build)/Vtb_seq +seed=$$seed $(call unit_random_start,$$seed) \
	      +verilator+coverage+file+$(BUILD_DIR)/unit-seq-$(build)/seed$$seed.dat \
	      > $(BUILD_DIR)/unit-seq-$(build)/seed$$seed.log 2>&1 || status=1; \
	    grep -E "^(ERROR|PASS|FAIL|%Error|%Fatal|\[)" $(BUILD_DIR)/unit-seq-$(build)/seed$$seed.log \
	      | head -n 30; \
	    grep -q "^PASS tb_seq" $(BUILD_DIR)/unit-seq-$(build)/seed$$seed.log || status=1; \
	    $(call unit_fail_fast,status); \
	  done;) \
	exit $$status

# schedule estimate of the 512 cubed INT8 matmul from memory against timing stand-ins, outside CI
.PHONY: seq-rate
seq-rate: $(foreach build,$(BUILDS),$(BUILD_DIR)/unit-seq-$(build)/Vtb_seq)
	@status=0; \
	$(foreach build,$(BUILDS), \
	  echo "seq-rate $(build)"; \
	  $(BUILD_DIR)/unit-seq-$(build)/Vtb_seq +rate $(call unit_random_start,1) > $(BUILD_DIR)/unit-seq-$(build)/rate.log 2>&1 \
	    || status=1; \
	  grep -E "^(ERROR|%Error|%Fatal|\[)" $(BUILD_DIR)/unit-seq-$(build)/rate.log | head -n 30; \
	  grep -q "^\[tb_seq\] 0 errors" $(BUILD_DIR)/unit-seq-$(build)/rate.log || status=1;) \
	exit $$status
