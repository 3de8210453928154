# Jumilla-MXU build and test entry points

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)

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

# the large build is checked module by module, because flattening it takes
# more memory than a flow machine has, the small build also flattened
elab_script_large := syn/elab_check.ys
elab_script_small := syn/elab_flat.ys
elab_read_large := --keep-hierarchy
elab_read_small :=

VERILATOR_WARN := -Wall
VERILATOR_SIM_FLAGS := --assert --x-assign unique --x-initial unique \
	-CFLAGS -O1 -CFLAGS -std=c++17 --output-split 20000 -j $(JOBS)

UNIT_TESTS :=

export PYTHON

.PHONY: help lint elab test clean tools ci mutants

help:
	@echo "targets: ci lint elab test mutants test-<unit> test-top test-top-long clean"

# tools must be present; a missing one fails the target
tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS) $(PYTHON) g++; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tests/top.mk
-include dv/tests/perf.mk

lint: tools $(foreach build,$(BUILDS),lint-$(build))

lint-%: tools
	@echo "lint verilator $*"
	$(VERILATOR) --lint-only $(VERILATOR_WARN) dv/lint/waivers.vlt \
	  -f $(RTL_F) -f $(MODELS_F) --top-module $(TOP) -GBUILD=$(build_value_$*)
	@echo "lint slang $*"
	$(SLANG) -q -f $(RTL_F) -f $(MODELS_F) --top $(TOP) -G BUILD=$(build_param_$*)

elab: tools $(foreach build,$(BUILDS),elab-$(build))

elab-%: tools
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab yosys $*"
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
	  -p "read_slang $(elab_read_$*) -f syn/macros.f -f $(RTL_F) --top $(TOP) -G BUILD=$(build_param_$*); script $(elab_script_$*)"

test: tools $(UNIT_TESTS) test-top

MUTANT_UNITS ?= regs,cmd,axi,dma,seq,spad,feed,array,colred,acc,vpu
MUTANT_JOBS ?= $(JOBS)

# mutants of the units whose own tests pass, small build
mutants: tools
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS)

ci: lint test elab mutants

clean:
	rm -rf $(BUILD_DIR)
