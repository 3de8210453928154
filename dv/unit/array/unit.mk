# PE array and column reduction against integer and binary32 dot products, both builds

UNIT_TESTS += test-array

ARRAY_SEEDS_large := 1
ARRAY_SEEDS_small := 1 2 3
ARRAY_ROWS_large := 300
ARRAY_ROWS_small := 3000
ARRAY_SRC := rtl/jm_pkg.sv -f rtl/array/array.f -f rtl/colred/colred.f -f dv/sva/array.f \
	dv/unit/pe/tb_lane_pkg.sv dv/unit/array/tb_array.sv

.PHONY: test-array test-array-large test-array-small test-array-round build-array

# The dataflow optimization is off on both builds. On the large build its merged expressions
# need several GB per file in the C++ compiler. On the small build it doubled the compile, and
# because it numbers its temporaries across the whole model, one mutated line changed nearly
# every file of a mutant copy. The large array columns are one hierarchical block, and the
# compile runs four jobs on separate files, since Verilator otherwise joins the files into one
# per job.
ARRAY_VFLAGS_large := -fno-dfg --build-jobs 4 --output-groups 0
ARRAY_VFLAGS_small := -fno-dfg
ARRAY_BUILDS ?= small
COVERAGE_FILES += $(foreach build,$(ARRAY_BUILDS),\
	$(foreach seed,$(ARRAY_SEEDS_$(build)),$(BUILD_DIR)/unit-array-$(build)/seed$(seed).dat))

test-array: $(foreach build,$(ARRAY_BUILDS),test-array-$(build)) test-array-round

build-array: $(foreach build,$(ARRAY_BUILDS),$(BUILD_DIR)/unit-array-$(build)/Vtb_array) \
	$(BUILD_DIR)/unit-array-round/Vtb_colred_round

$(BUILD_DIR)/unit-array-large/Vtb_array $(BUILD_DIR)/unit-array-small/Vtb_array: \
		$(BUILD_DIR)/unit-array-%/Vtb_array: verilator-force
	@mkdir -p $(@D)
	@echo "test-array $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary -Wno-fatal $(ARRAY_VFLAGS_$*) --hierarchical --top-module tb_array \
	  -GBUILD=$(build_value_$*) --Mdir $(@D) -o Vtb_array dv/unit/array/tb_array.vlt $(ARRAY_SRC) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

test-array-large test-array-small: test-array-%: $(BUILD_DIR)/unit-array-%/Vtb_array
	@status=0; \
	for seed in $(ARRAY_SEEDS_$*); do \
	  echo "test-array $*: seed $$seed, $(ARRAY_ROWS_$*) rows"; \
	  $(BUILD_DIR)/unit-array-$*/Vtb_array $(call unit_random_start,$$seed) +rows=$(ARRAY_ROWS_$*) \
	    +verilator+coverage+file+$(BUILD_DIR)/unit-array-$*/seed$$seed.dat \
	    > $(BUILD_DIR)/unit-array-$*/seed$$seed.log 2>&1 || status=1; \
	  grep -E "^(ERROR|PASS|FAIL|  |%Error|\[)" $(BUILD_DIR)/unit-array-$*/seed$$seed.log | head -n 30; \
	  $(call unit_fail_fast,status); \
	done; \
	exit $$status

# The large build's E2M1 blocks round a narrow lane, which the small array never builds, so the
# rounding stage is also run on its own at that width.
ROUND_SEEDS := 1 2
COVERAGE_FILES += $(foreach seed,$(ROUND_SEEDS),$(BUILD_DIR)/unit-array-round/seed$(seed).dat)
ROUND_SRC := rtl/jm_pkg.sv rtl/array/jm_prefix_add.sv rtl/colred/jm_colred_lzc.sv \
	rtl/colred/jm_colred_round.sv dv/unit/pe/tb_lane_pkg.sv dv/unit/array/tb_colred_round.sv

$(BUILD_DIR)/unit-array-round/Vtb_colred_round: verilator-force
	@mkdir -p $(@D)
	@echo "test-array-round: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary -Wno-fatal --top-module tb_colred_round \
	  --Mdir $(@D) -o Vtb_colred_round $(ROUND_SRC) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

test-array-round: $(BUILD_DIR)/unit-array-round/Vtb_colred_round
	@status=0; \
	for seed in $(ROUND_SEEDS); do \
	  echo "test-array-round: seed $$seed"; \
	  $(BUILD_DIR)/unit-array-round/Vtb_colred_round $(call unit_random_start,$$seed) \
	    +verilator+coverage+file+$(BUILD_DIR)/unit-array-round/seed$$seed.dat \
	    > $(BUILD_DIR)/unit-array-round/seed$$seed.log 2>&1 || status=1; \
	  grep -E "^(ERROR|PASS|FAIL|  |%Error|\[)" $(BUILD_DIR)/unit-array-round/seed$$seed.log | head -n 30; \
	  $(call unit_fail_fast,status); \
	done; \
	exit $$status
