# line, branch and cover-point coverage of rtl/ from the unit testbenches and the small top

# The builds of make test carry the instrumentation, so make coverage adds no build of its own.
# The mutant copies are built with COVERAGE=off.
COVERAGE ?= on
COVERAGE_LARGE_TOP ?= off
VERILATOR_PLAIN_FLAGS := $(VERILATOR_SIM_FLAGS)

# The point registration of the small top is one function of about 40,000 lines, which takes
# the C++ compiler longer than the rest of the build, so long functions are split.
COVERAGE_VFLAGS := --coverage-line --coverage-user --output-split-cfuncs 2000
VERILATOR_SIM_FLAGS += $(if $(filter on,$(COVERAGE)),$(COVERAGE_VFLAGS))

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/tests/coverage_exclusions.txt
COVERAGE_REPORT := $(PYTHON) dv/py/coverage_report.py --exclusions $(COVERAGE_EXCLUSIONS) \
	--merge-tool $(VERILATOR_COVERAGE)

# every run of make test writes one file, and the unit makefiles add theirs to COVERAGE_FILES
COVERAGE_FILES += $(foreach test,$(call top_tests,small),$(BUILD_DIR)/top-small/coverage/$(test).dat)

.PHONY: coverage coverage-clean coverage-report

coverage: tools .WAIT coverage-clean .WAIT test .WAIT coverage-report

coverage-clean:
	@rm -rf $(COVERAGE_DIR) $(COVERAGE_FILES)

# the list goes through a file, because it holds several hundred paths
coverage-report: $(PYTHON_DEPS)
	$(shell mkdir -p $(COVERAGE_DIR))$(file >$(COVERAGE_DIR)/files.txt,$(COVERAGE_FILES))
	@$(COVERAGE_REPORT) --name coverage --out $(COVERAGE_DIR) --list $(COVERAGE_DIR)/files.txt

include dv/tests/coverage_large.mk
