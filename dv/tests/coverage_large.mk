# line, branch and cover-point coverage of the large build, outside CI

# The merge takes the large top's tests, the large-build runs of the unit testbenches and the
# unit runs that no build parameter reaches (FP32 adder, rounding stage, scoreboard
# configurations, RAM shapes, multiplier and converter), which the small merge also takes.
# A test left out of the large top's run needs a reason here, and the report prints it.
COVERAGE_LARGE_SKIP ?= mm_dr7_u8_mem
coverage_large_reason_mm_dr7_u8_mem := K = 65,536 with operands in memory takes hours on the \
	large top, so it runs on its own on the build without coverage

# The large top and the large array are the two builds of several GB. A command that serializes
# them with other large jobs on the machine goes in COVERAGE_LARGE_LOCK.
COVERAGE_LARGE_LOCK ?=
COVERAGE_LARGE_TIMEOUT ?= 7200

# the lines only the large build has are found against the small build's report of the same rtl/
COVERAGE_LARGE_REFERENCE ?= $(COVERAGE_DIR)
COVERAGE_LARGE_DIR := $(COVERAGE_DIR)-large

coverage_large_tests = $(filter-out $(COVERAGE_LARGE_SKIP),$(call top_tests,large))
COVERAGE_LARGE_UNIT_FILES = $(sort $(foreach file,$(COVERAGE_FILES),$(if $(findstring -small/,$(file)),,$(file))) \
	$(foreach seed,$(ARRAY_SEEDS_large),$(BUILD_DIR)/unit-array-large/seed$(seed).dat))
COVERAGE_LARGE_FILES = $(COVERAGE_LARGE_UNIT_FILES) \
	$(foreach test,$(coverage_large_tests),$(BUILD_DIR)/top-large/coverage/$(test).dat)

.PHONY: coverage-large coverage-large-clean coverage-large-units coverage-large-top coverage-large-report

# every step runs after a failed one, so that the report always prints what it has
coverage-large: tools
	@$(MAKE) --no-print-directory coverage-large-clean
	@status=0; \
	$(MAKE) --no-print-directory coverage-large-units || status=1; \
	$(MAKE) --no-print-directory coverage-large-top || status=1; \
	$(MAKE) --no-print-directory coverage-large-report || status=1; \
	exit $$status

coverage-large-clean:
	@rm -rf $(COVERAGE_LARGE_DIR) $(COVERAGE_LARGE_FILES)

# The unit targets run both builds of a testbench, the small one included.
coverage-large-units:
	@status=0; \
	$(MAKE) --no-print-directory $(UNIT_TESTS) || status=1; \
	$(COVERAGE_LARGE_LOCK) $(MAKE) --no-print-directory test-array-large || status=1; \
	exit $$status

# The test runs take the built testbench as it is (-o), so nothing is rebuilt outside the lock.
coverage-large-top:
	@mkdir -p $(COVERAGE_LARGE_DIR)
	@awk -v skip="$(COVERAGE_LARGE_SKIP)" 'BEGIN { split(skip, names); for (i in names) left[names[i]] } \
	  $$1 ~ /^#/ || !NF || $$1 in left { next } { print }' dv/tests/top_large.list > $(COVERAGE_LARGE_DIR)/top_large.list
	$(COVERAGE_LARGE_LOCK) $(MAKE) --no-print-directory COVERAGE_LARGE_TOP=on $(BUILD_DIR)/top-large/jm_top_tb
	JM_TEST_TIMEOUT=$(COVERAGE_LARGE_TIMEOUT) $(MAKE) --no-print-directory COVERAGE_LARGE_TOP=on \
	  -o $(BUILD_DIR)/top-large/jm_top_tb $(addprefix top-large-,$(coverage_large_tests))
	@$(TOP_RUN) summary large $(BUILD_DIR)/top-large $(COVERAGE_LARGE_DIR)/top_large.list

# the list goes through a file, because it holds several hundred paths
coverage-large-report: $(PYTHON_DEPS)
	$(shell mkdir -p $(COVERAGE_LARGE_DIR))$(file >$(COVERAGE_LARGE_DIR)/files.txt,$(COVERAGE_LARGE_FILES))
	@$(COVERAGE_REPORT) --name coverage-large --out $(COVERAGE_LARGE_DIR) --list $(COVERAGE_LARGE_DIR)/files.txt \
	  --reference $(COVERAGE_LARGE_REFERENCE) --test-list dv/tests/top_large.list \
	  $(foreach test,$(COVERAGE_LARGE_SKIP),--not-included "$(test)=$(coverage_large_reason_$(test))")
