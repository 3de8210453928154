# top-level acceptance tests on jm_mxu_top

TOP_MODEL_SRCS := $(filter-out %_selftest.cpp,$(wildcard dv/model/*.cpp))
TOP_HARNESS_SRCS := $(abspath $(wildcard dv/harness/*.cpp) $(TOP_MODEL_SRCS) $(wildcard dv/tests/*.cpp))
TOP_HARNESS_DEPS := $(TOP_HARNESS_SRCS) $(wildcard dv/harness/*.h dv/model/*.h dv/tests/*.h)
TOP_INCLUDES := -CFLAGS -I$(abspath dv/harness) -CFLAGS -I$(abspath dv/model) -CFLAGS -I$(abspath dv/tests)
TOP_SVA_F ?= $(SVA_F)
TOP_PERF_F := dv/perf/perf.f
TOP_RUN := dv/tests/run_top.sh
TOP_KNOWN := dv/tests/known_failures.txt

# The large array columns are compiled once as a hierarchical block. The dataflow optimization
# is off on both builds, because its merged expressions make C++ files that take several GB
# and many minutes each to compile. Output groups are off, so the compile jobs get separate
# files rather than one joined file each. The small top is the longest path of make ci, so it
# takes JOBS compile jobs of its own beside the job server. The large top keeps four, which
# bounds its memory. Verilator ignores --build-jobs and compiles through the job server when
# MAKEFLAGS names one, so MAKEFLAGS is cleared for the top builds. A top-level run spends about
# 98% of its time in the Verilated model, and -O2 or -Os made the runs slower, so the harness
# keeps the default optimization.
TOP_VFLAGS_large := --hierarchical dv/tests/top.vlt -fno-dfg --build-jobs 4 --output-groups 0
TOP_VFLAGS_small := -fno-dfg --build-jobs $(JOBS) --output-groups 0

# the large top is instrumented only for make coverage-large
TOP_SIM_FLAGS_small = $(VERILATOR_SIM_FLAGS)
TOP_SIM_FLAGS_large = $(if $(filter on,$(COVERAGE_LARGE_TOP)),$(VERILATOR_SIM_FLAGS),$(VERILATOR_PLAIN_FLAGS))

.PHONY: test-top test-top-large test-top-long top-model-selftest top-force

# verilator decides itself what to rebuild
top-force:

$(BUILD_DIR)/top-%/jm_top_tb: $(TOP_HARNESS_DEPS) top-force
	@mkdir -p $(BUILD_DIR)/top-$*
	@echo "top $*: build"
	@MAKEFLAGS= $(VERILATOR) --cc --exe --build $(TOP_SIM_FLAGS_$*) -Wno-fatal $(TOP_VFLAGS_$*) \
	  -f $(RTL_F) -f $(MODELS_F) -f $(TOP_SVA_F) -f $(TOP_PERF_F) --top-module $(TOP) -GBUILD=$(build_value_$*) \
	  --Mdir $(BUILD_DIR)/top-$* -o jm_top_tb $(TOP_INCLUDES) -CFLAGS -DJM_BUILD=$(build_value_$*) \
	  $(TOP_HARNESS_SRCS) > $(BUILD_DIR)/top-$*/build.log 2>&1 || \
	  { tail -40 $(BUILD_DIR)/top-$*/build.log; exit 1; }

$(BUILD_DIR)/top-model/jm_model_selftest: dv/model/jm_model_selftest.cpp $(TOP_MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	g++ -std=c++17 -O2 -Wall -Idv/model -o $@ dv/model/jm_model_selftest.cpp $(TOP_MODEL_SRCS)

top-model-selftest: $(BUILD_DIR)/top-model/jm_model_selftest
	$(BUILD_DIR)/top-model/jm_model_selftest

# Every test of a list is its own target, so tests run side by side. A test target records
# PASS, FAIL or KNOWN and succeeds, and the summary target fails on any FAIL or missing result.
TOP_BUILDS ?= small
TOP_MODE ?=

top_tests = $(shell awk '$$1 !~ /^#/ && NF { print $$1 }' dv/tests/top_$(1).list)
top_seed = $(shell awk '$$1 == "$(2)" { print $$2; exit }' dv/tests/top_$(1).list)

define top_build_rules
.PHONY: top-prepare-$(1) test-top-$(1)-summary $(foreach test,$(call top_tests,$(1)),top-$(1)-$(test))

top-prepare-$(1):
	@rm -rf $(BUILD_DIR)/top-$(1)/dumps $(BUILD_DIR)/top-$(1)/results $(BUILD_DIR)/top-$(1)/coverage
	@mkdir -p $(BUILD_DIR)/top-$(1)/dumps $(BUILD_DIR)/top-$(1)/results $(BUILD_DIR)/top-$(1)/logs \
	  $(BUILD_DIR)/top-$(1)/coverage

$(foreach test,$(call top_tests,$(1)),top-$(1)-$(test)): top-$(1)-%: $(BUILD_DIR)/top-$(1)/jm_top_tb top-prepare-$(1)
	@$(TOP_RUN) test $(1) $(BUILD_DIR)/top-$(1) $(TOP_KNOWN) $$* $$(call top_seed,$(1),$$*) $(TOP_MODE)

test-top-$(1)-summary: top-model-selftest $(PYTHON_DEPS) $(foreach test,$(call top_tests,$(1)),top-$(1)-$(test))
	@$(TOP_RUN) summary $(1) $(BUILD_DIR)/top-$(1) dv/tests/top_$(1).list
endef

$(foreach build,$(sort $(TOP_BUILDS) large small),$(eval $(call top_build_rules,$(build))))

test-top: $(foreach build,$(TOP_BUILDS),$(BUILD_DIR)/top-$(build)/jm_top_tb test-top-$(build)-summary)

test-top-large:
	$(MAKE) test-top TOP_BUILDS=large

test-top-long:
	$(MAKE) test-top TOP_MODE=--long
