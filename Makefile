# Jumilla-MXU build and test entry points

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

VERILATOR ?= verilator
VERIBLE_FORMAT ?= verible-verilog-format
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

# every target runs in parallel unless the command line sets its own job count
ifeq ($(MAKELEVEL),0)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
MAKEFLAGS += --output-sync=target
endif

BUILD_DIR := build
RTL_F := rtl/jm_mxu.f
SVA_F := dv/sva/sva.f
MODELS_F := dv/models/models.f
TOP := jm_mxu_top
BUILDS := large small

build_param_large := jm_pkg::JM_BUILD_LARGE
build_param_small := jm_pkg::JM_BUILD_SMALL
build_value_large := 0
build_value_small := 1

# python environment
VENV := build/venv
HOST_PYTHON ?= python3
PYTHON ?= $(abspath $(VENV))/bin/python
PY_REQUIREMENTS := dv/py/requirements.txt
VENV_STAMP := $(VENV)/requirements.txt
PYTHON_DEPS := $(if $(filter $(abspath $(VENV))/bin/python,$(PYTHON)),$(VENV_STAMP))

# The code that Verilator marks slow (constructors, initial values, coverage point registration)
# runs once, so it is compiled without optimization. At -O1 the largest such file of the
# instrumented small top took over eight minutes to compile, and at -O0 74 s.
VERILATOR_OPT_FLAGS := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0

# Verilator compiles through the make job server, so no -j is given here. A fixed -j would
# start its own compile jobs beside every other build.
VERILATOR_WARN := -Wall
VERILATOR_SIM_FLAGS := --assert --x-assign unique --x-initial unique \
	-CFLAGS -std=c++17 --output-split 20000 $(VERILATOR_OPT_FLAGS)

# The PE, DMA, scratchpad and row reduction testbenches (2 to 12 MB of C++) and the control and
# post-process testbenches (15 to 37 MB) are compiled as one file, because the precompiled headers
# and the split files cost more than that one compile. With ccache off on the RTL of commit
# 36187e2, the small PE build took 17.5 CPU seconds against 27.6 split, the two DMA builds 11.0
# and 12.1 against 26.5 and 30.6, and the scratchpad builds 34.6 and 58.1 against 44.8 and 72.7.
# The special-function testbench took as long either way and stays split.
VERILATOR_ONE_FILE := -MAKEFLAGS VM_PARALLEL_BUILDS=0

# A mutant copy sets FAIL_FAST, and the seed loops of the unit tests then stop at the first
# failure, which is all a kill needs. make test and make test-<unit> run every seed.
unit_fail_fast = [ -z "$(FAIL_FAST)" ] || [ $$$(1) -eq 0 ] || exit 1

# Every unit run starts from random initial state drawn from its seed. The build flags
# --x-assign unique and --x-initial unique only let the run choose its initial values, and
# without these arguments every unreset flop and memory word starts at 0. The seed must not be
# 0, because Verilator then takes one from the clock.
unit_random_start = +verilator+rand+reset+2 +verilator+seed+$(1)

# Verilator's makefiles compile through ccache when it is installed. The mutant copies and the
# testbenches that share the Verilator runtime then reuse the objects of unchanged files.
OBJCACHE ?= $(shell command -v ccache)
CCACHE_DIR ?= $(abspath build/ccache)
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

UNIT_TESTS :=

# Verilator decides itself what to rebuild, so the unit testbenches without a list of sources
# depend on this target. make build-<unit> builds the testbenches of test-<unit> without
# running them.
.PHONY: verilator-force
verilator-force:

export PYTHON OBJCACHE CCACHE_DIR CCACHE_SLOPPINESS

.PHONY: help lint elab test clean tools venv ci mutants

help:
	@echo "targets: ci lint elab test coverage mutants formal formal-slow test-<unit> formal-<unit> test-top test-top-long coverage-large venv synth pnr gates clean"

# tools and pinned python packages must be present; a missing one fails the target
define PY_PIN_CHECK
import sys
from importlib.metadata import PackageNotFoundError, version

def installed(name):
    try:
        return version(name)
    except PackageNotFoundError:
        return "none"

wrong = []
for line in open(sys.argv[1]):
    pin = line.split("#")[0].strip()
    if not pin:
        continue
    name, _, wanted = pin.partition("==")
    if not wanted or installed(name) != wanted:
        wrong.append(f"{pin} (installed: {installed(name)})")
if wrong:
    sys.exit("python packages: " + ", ".join(wrong))
endef
export PY_PIN_CHECK

tools: $(PYTHON_DEPS)
	@for tool in $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(YOSYS) $(PYTHON) g++; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(PYTHON) -c "$$PY_PIN_CHECK" $(PY_REQUIREMENTS)

venv: $(VENV_STAMP)

# several makes may start at once in a shared tree, so the environment is built under a lock
$(VENV_STAMP): $(PY_REQUIREMENTS)
	@mkdir -p $(dir $(VENV))
	flock $(VENV).lock bash -c 'cmp -s $< $@ || { \
	  $(HOST_PYTHON) -m venv --clear $(VENV) && \
	  $(VENV)/bin/python -m pip install --quiet --disable-pip-version-check -r $< && \
	  cp $< $@; }'

include dv/tests/coverage.mk
include $(sort $(wildcard dv/unit/*/unit.mk))
include dv/formal.mk
-include dv/tests/top.mk
-include dv/tests/perf.mk
-include syn/synth.mk
-include syn/pnr.mk
-include dv/gates/gates.mk

# lint
.PHONY: lint-large lint-small lint-mutants lint-verilator-small lint-verilator-large-column \
	lint-verilator-large-top lint-slang-large lint-slang-small lint-format

lint: tools .WAIT lint-large lint-small lint-mutants lint-format

# the design and its bound checkers are kept in Verible's default format
lint-format:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "missing tool: $(VERIBLE_FORMAT)"; exit 1; }
	@status=0; for file in $$(git ls-files 'rtl/*.sv' 'dv/sva/*.sv'); do \
	  $(VERIBLE_FORMAT) "$$file" | cmp -s - "$$file" || { echo "not in Verible format: $$file"; status=1; }; \
	done; exit $$status

lint-small: lint-verilator-small lint-slang-small
lint-large: lint-verilator-large-column lint-verilator-large-top lint-slang-large

# every mutant row must still find its line, or make mutants would report it as failing
lint-mutants: tools
	$(PYTHON) dv/mutants/run.py --check --units $(MUTANT_UNITS)

lint-verilator-small: tools
	$(VERILATOR) --lint-only $(VERILATOR_WARN) dv/lint/waivers.vlt \
	  -f $(RTL_F) -f $(MODELS_F) --top-module $(TOP) -GBUILD=$(build_value_small)

lint-slang-large lint-slang-small: lint-slang-%: tools
	$(SLANG) -q -f $(RTL_F) -f $(MODELS_F) --top $(TOP) -G BUILD=$(build_param_$*)

# The large PE column is linted on its own, and the top level sees only its ports through a
# shell module generated from jm_pe_col_large.sv, which still checks the widths and connections
# of the column's ports. Linting all 4,096 PEs in one Verilator run takes about 14 minutes and
# 4.5 GB. slang elaborates the whole large build.
LARGE_COLUMN := jm_pe_col_large
LARGE_COLUMN_SV := rtl/array/$(LARGE_COLUMN).sv
LINT_SHELL_DIR := $(BUILD_DIR)/lint/shell

lint-verilator-large-column: tools
	$(VERILATOR) --lint-only $(VERILATOR_WARN) dv/lint/waivers.vlt \
	  rtl/jm_pkg.sv -f rtl/array/array.f --top-module $(LARGE_COLUMN)

$(LINT_SHELL_DIR)/jm_mxu.f: $(LARGE_COLUMN_SV) $(RTL_F) rtl/array/array.f
	@mkdir -p $(@D)
	sed -n '/^module $(LARGE_COLUMN)\b/,/^);/p' $(LARGE_COLUMN_SV) > $(@D)/$(LARGE_COLUMN).sv
	echo endmodule >> $(@D)/$(LARGE_COLUMN).sv
	grep -q '^);' $(@D)/$(LARGE_COLUMN).sv
	grep -qx '$(LARGE_COLUMN_SV)' rtl/array/array.f
	sed 's#^$(LARGE_COLUMN_SV)$$#$(@D)/$(LARGE_COLUMN).sv#' rtl/array/array.f > $(@D)/array.f
	grep -qx -- '-f rtl/array/array.f' $(RTL_F)
	sed 's#^-f rtl/array/array.f$$#-f $(@D)/array.f#' $(RTL_F) > $@

lint-verilator-large-top: tools $(LINT_SHELL_DIR)/jm_mxu.f
	$(VERILATOR) --lint-only $(VERILATOR_WARN) dv/lint/waivers.vlt \
	  -f $(LINT_SHELL_DIR)/jm_mxu.f -f $(MODELS_F) --top-module $(TOP) -GBUILD=$(build_value_large)

# elaboration
.PHONY: elab-large elab-small elab-large-column elab-large-top

ELAB_READ := read_slang -f syn/macros.f -f $(RTL_F)

# read_slang hands Yosys one flat module, so the checks run once on it, with no flatten or second
# check, and the assertion fails the target if anything beside the black boxes was left as a
# module of its own.
ELAB_CHECK := script syn/elab_check.ys; select -assert-mod-count 1 *

elab: tools .WAIT elab-large elab-small
elab-large: elab-large-column elab-large-top

elab-small elab-large-column elab-large-top: tools
	@mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp $(elab_wrapper_$@) $(YOSYS) -q -l $(BUILD_DIR)/elab/$(@:elab-%=%).log \
	  -p "$(elab_read_$@); $(ELAB_CHECK)"

elab_read_elab-small := $(ELAB_READ) --top $(TOP) -G BUILD=$(build_param_small)
elab_read_elab-large-column := $(ELAB_READ) --top $(LARGE_COLUMN)
elab_read_elab-large-top := $(ELAB_READ) --blackboxed-module $(LARGE_COLUMN) --top $(TOP) \
	-G BUILD=$(build_param_large)

# The large top takes over 7 GB (7,166 MB and 271 CPU seconds at commit 187d5e2, 150 s of them
# in check and 69 s in opt_clean), so a shared machine can run it under a lock (for example
# LARGE_JOB_WRAPPER="flock /path/to/lock").
LARGE_JOB_WRAPPER ?=
elab_wrapper_elab-large-top := $(LARGE_JOB_WRAPPER)

# tests
test: tools .WAIT test-top $(UNIT_TESTS)

MUTANT_UNITS ?= regs,cmd,axi,dma,seq,spad,feed,array,colred,acc,vpu,sfu,sb
# half the job slots at most, so the top-level tests are not held back behind the mutant builds
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

.PHONY: mutants-run mutants-equiv

# mutants of the units whose own tests pass, small build, and the equivalence proofs of the
# survivors that no test can catch
mutants: tools .WAIT mutants-run mutants-equiv

mutants-run: tools
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS)

mutants-equiv: tools
	$(PYTHON) dv/mutants/equiv.py --jobs 2

# The tool check runs alone first, because make postpones every target that waits on a running
# prerequisite until all other startable targets have started. Each target then runs in a make
# of its own that shares the job slots, so its finish time is printed as soon as it ends.
# The time keyword of bash counts the CPU time of every process the target's make waited for.
CI_START := $(shell date +%s)
CI_TARGETS := lint elab test mutants formal
CI_ELAPSED = $$(( $$(date +%s) - $(CI_START) ))
ci_time = TIMEFORMAT="ci: $(1) took %0R s wall, %0U s user and %0S s system CPU"; time

.PHONY: $(addprefix ci-,$(CI_TARGETS))

ci: tools .WAIT $(addprefix ci-,$(CI_TARGETS))

$(addprefix ci-,$(filter-out test,$(CI_TARGETS))): ci-%:
	@status=0; \
	$(call ci_time,$*) $(MAKE) --no-print-directory $* || status=1; \
	if [ $$status -eq 0 ]; then \
	  echo "ci: $* passed after $(CI_ELAPSED) s"; \
	else \
	  echo "ci: $* failed after $(CI_ELAPSED) s"; \
	fi; \
	exit $$status

# Coverage reads the data that the test runs write, so it follows test in the same job. It runs
# after a failed test too, so that its result is always printed.
ci-test:
	@$(MAKE) --no-print-directory coverage-clean
	@status=0; \
	if $(call ci_time,test) $(MAKE) --no-print-directory test; then \
	  echo "ci: test passed after $(CI_ELAPSED) s"; \
	else \
	  echo "ci: test failed after $(CI_ELAPSED) s"; status=1; \
	fi; \
	if $(call ci_time,coverage) $(MAKE) --no-print-directory coverage-report; then \
	  echo "ci: coverage passed after $(CI_ELAPSED) s"; \
	else \
	  echo "ci: coverage failed after $(CI_ELAPSED) s"; status=1; \
	fi; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
