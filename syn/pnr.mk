# layout of every unit on ASAP7, one unit at a time

PNR_DIR := $(BUILD_DIR)/pnr
PNR_WORK := $(abspath $(PNR_DIR)/flow)
PNR_RESULTS := $(PNR_WORK)/results/asap7/jm_mxu
PNR_REPORTS := $(PNR_WORK)/reports/asap7/jm_mxu
PNR_LOGS := $(PNR_WORK)/logs/asap7/jm_mxu
PNR_CORES ?= 2

# small build unless the name ends in _large
PNR_SMALL := BUILD jm_pkg::JM_BUILD_SMALL
PNR_LARGE := BUILD jm_pkg::JM_BUILD_LARGE

PNR_UNITS := regs sb axi_mst pe colred_col cordic_stage acc_slice cmd dma seq feed spad \
	pe_col colred_col_large acc_slice_large

pnr_design_regs := jm_regs
pnr_params_regs := $(PNR_SMALL)
pnr_design_sb := jm_sb
pnr_params_sb := ENTRIES jm_cmd_pkg::SB_ENTRIES RESERVED jm_cmd_pkg::SB_RESERVED \
	ID_W jm_pkg::CMD_ID_W REGION_W jm_cmd_pkg::REGION_W ADDR_W jm_pkg::SPAD_ADDR_W \
	RELEASES jm_cmd_pkg::SB_RELEASE_PORTS
pnr_design_axi_mst := jm_axi_mst
pnr_params_axi_mst := $(PNR_SMALL)
pnr_design_pe := jm_pe
pnr_params_pe := FP4_LANE 0
pnr_design_colred_col := jm_colred_col
pnr_params_colred_col := $(PNR_SMALL) COL 0
pnr_design_cordic_stage := jm_sfu_stage
pnr_params_cordic_stage := ITERATION 1
pnr_design_acc_slice := jm_acc_slice
pnr_params_acc_slice := $(PNR_SMALL)
pnr_design_cmd := jm_cmd
pnr_params_cmd := $(PNR_SMALL)
pnr_design_dma := jm_dma
pnr_params_dma := $(PNR_SMALL)
pnr_design_seq := jm_seq
pnr_params_seq := $(PNR_SMALL)
pnr_design_feed := jm_feed
pnr_params_feed := $(PNR_SMALL)
pnr_design_spad := jm_spad
pnr_params_spad := $(PNR_SMALL)
pnr_design_pe_col := jm_pe_col
pnr_params_pe_col := $(PNR_SMALL)
pnr_design_colred_col_large := jm_colred_col
pnr_params_colred_col_large := $(PNR_LARGE) COL 0
pnr_design_acc_slice_large := jm_acc_slice
pnr_params_acc_slice_large := $(PNR_LARGE)

PNR_SOURCES = syn/config.mk syn/jm_mxu.sdc syn/flist.py syn/pnr_corners.tcl \
	$(shell python3 syn/flist.py syn/macros.f rtl/jm_mxu.f)

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))

# one layout after the other, because a layout uses several GB and PNR_CORES threads.
# A unit that fails leaves no report, and the table then fails on it
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory $(PNR_DIR)/$$unit.done || echo "pnr $$unit: failed"; \
	done
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@python3 syn/pnr_report.py --dir $(PNR_DIR) --units $(PNR_UNITS)

$(foreach unit,$(PNR_UNITS),$(eval pnr-$(unit): $(PNR_DIR)/$(unit).done))

# the flow runs as a separate make, so this make's variables must not leak into it.
# The route database is asked for first, because the flow has no rule of its own for
# the global route SDC that the final report needs. The GDS is not written
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) JM_VARIANT=$(1) \
	JM_DESIGN=$(pnr_design_$(1)) JM_PARAMS="$(pnr_params_$(1))" NUM_CORES=$(PNR_CORES) \
	POST_FINAL_REPORT_TCL=$(abspath syn/pnr_corners.tcl) $(pnr_flow_$(1)) \
	$(PNR_RESULTS)/$(1)/5_route.odb $(PNR_LOGS)/$(1)/6_report.log $(PNR_RESULTS)/$(1)/6_final.sdc

$(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit).done): $(PNR_DIR)/%.done: $(PNR_SOURCES)
	@mkdir -p $(PNR_DIR)
	@echo "pnr $*: $(pnr_design_$*) $(pnr_params_$*)"
	@rm -rf $(PNR_RESULTS)/$* $(PNR_REPORTS)/$* $(PNR_LOGS)/$* $(PNR_WORK)/objects/asap7/jm_mxu/$*
	@rm -f $(PNR_DIR)/$*.time
	@{ git rev-parse --short HEAD; git diff --quiet HEAD -- rtl syn ':!*.rst' || echo modified; } | \
	  paste -sd ' ' > $(PNR_DIR)/$*.commit
	@start=$$(date +%s); \
	  $(call pnr_flow,$*) > $(PNR_DIR)/$*.flow.log 2>&1; status=$$?; \
	  echo "wall_s $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*.time; \
	  echo "threads $(PNR_CORES)" >> $(PNR_DIR)/$*.time; \
	  if [ $$status -ne 0 ]; then tail -30 $(PNR_DIR)/$*.flow.log; exit 1; fi
	@mv $(PNR_DIR)/$*.commit $@
