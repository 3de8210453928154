# top-level acceptance tests on jm_mxu_top

TOP_MODEL_SRCS := $(filter-out %_selftest.cpp,$(wildcard dv/model/*.cpp))
TOP_HARNESS_SRCS := $(abspath $(wildcard dv/harness/*.cpp) $(TOP_MODEL_SRCS) $(wildcard dv/tests/*.cpp))
TOP_HARNESS_DEPS := $(TOP_HARNESS_SRCS) $(wildcard dv/harness/*.h dv/model/*.h dv/tests/*.h)
TOP_INCLUDES := -CFLAGS -I$(abspath dv/harness) -CFLAGS -I$(abspath dv/model) -CFLAGS -I$(abspath dv/tests)
TOP_SVA_F ?= $(SVA_F)
TOP_RUN := dv/tests/run_top.sh
TOP_KNOWN := dv/tests/known_failures.txt

# the large array columns are compiled once as a hierarchical block. The dataflow optimization
# is off and four jobs compile separate files to keep the C++ compiler within memory
TOP_VFLAGS_large := --hierarchical dv/tests/top.vlt -fno-dfg --build-jobs 4 --output-groups 0
TOP_VFLAGS_small :=

.PHONY: test-top test-top-large test-top-long top-model-selftest top-force

# verilator decides itself what to rebuild
top-force:

$(BUILD_DIR)/top-%/jm_top_tb: $(TOP_HARNESS_DEPS) top-force
	@mkdir -p $(BUILD_DIR)/top-$*
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -Wno-fatal $(TOP_VFLAGS_$*) \
	  -f $(RTL_F) -f $(MODELS_F) -f $(TOP_SVA_F) --top-module $(TOP) -GBUILD=$(build_value_$*) \
	  --Mdir $(BUILD_DIR)/top-$* -o jm_top_tb $(TOP_INCLUDES) -CFLAGS -DJM_BUILD=$(build_value_$*) \
	  $(TOP_HARNESS_SRCS) > $(BUILD_DIR)/top-$*/build.log 2>&1 || \
	  { tail -40 $(BUILD_DIR)/top-$*/build.log; exit 1; }

$(BUILD_DIR)/top-model/jm_model_selftest: dv/model/jm_model_selftest.cpp $(TOP_MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	g++ -std=c++17 -O2 -Wall -Idv/model -o $@ dv/model/jm_model_selftest.cpp $(TOP_MODEL_SRCS)

top-model-selftest: $(BUILD_DIR)/top-model/jm_model_selftest
	$(BUILD_DIR)/top-model/jm_model_selftest

# each build is built and run on its own, so one that fails to build does not stop the other
TOP_BUILDS ?= small

test-top: top-model-selftest $(foreach build,$(TOP_BUILDS),$(BUILD_DIR)/top-$(build)/jm_top_tb)
	@status=0; \
	$(foreach build,$(TOP_BUILDS),$(TOP_RUN) $(build) $(BUILD_DIR)/top-$(build) \
	  dv/tests/top_$(build).list $(TOP_KNOWN) || status=1;) \
	exit $$status

test-top-large:
	$(MAKE) test-top TOP_BUILDS=large

test-top-long: top-model-selftest $(foreach build,$(TOP_BUILDS),$(BUILD_DIR)/top-$(build)/jm_top_tb)
	@status=0; \
	$(foreach build,$(TOP_BUILDS),$(TOP_RUN) $(build) $(BUILD_DIR)/top-$(build) \
	  dv/tests/top_$(build).list $(TOP_KNOWN) --long || status=1;) \
	exit $$status
