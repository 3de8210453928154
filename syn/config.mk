# OpenROAD-flow-scripts design config for the engine and its timed blocks

JM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# selected by the caller
JM_DESIGN ?= jm_mxu_top
JM_VARIANT ?= $(JM_DESIGN)
JM_PARAMS ?=
JM_BLACKBOXES ?=
JM_EXTRA_F ?=
JM_KEEP_UNITS ?= 0
JM_CUT ?=

export PLATFORM = asap7
export DESIGN_NAME = $(JM_DESIGN)
export DESIGN_NICKNAME = jm_mxu
export FLOW_VARIANT = $(JM_VARIANT)

export VERILOG_FILES = $(addprefix $(JM_ROOT)/,$(shell cd $(JM_ROOT) && \
	python3 syn/flist.py syn/macros.f rtl/jm_mxu.f $(JM_EXTRA_F)))
export VERILOG_TOP_PARAMS = $(JM_PARAMS)
export SYNTH_BLACKBOXES = $(JM_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL = $(if $(filter 1,$(JM_KEEP_UNITS)),$(JM_ROOT)/syn/keep_units.tcl)

# children removed from the top, their connections becoming ports, and the boundaries
# kept after the cut when asked for
ifneq ($(strip $(JM_CUT)),)
export JM_CUT
export JM_KEEP_UNITS
export SYNTH_CANONICALIZE_TCL = $(JM_ROOT)/syn/cut_units.tcl
endif

export SDC_FILE = $(JM_ROOT)/syn/jm_mxu.sdc

# the feeder's column buffer holds two tiles of 64 columns of 512 bits in the large
# build (65,536 bits) and is meant as flops, so the flow's memory guard is raised to it
export SYNTH_MEMORY_MAX_BITS = 65536

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# scratchpad and accumulator macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
