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

# whole units first, then the parts of the units past 40,000 cells
PNR_UNITS := regs sb axi_mst axi_mst_large seq seq_large \
	dma_intake dma_agen_rd dma_agen_wr dma_rd_pack dma_wr_pack \
	cmd_fetch cmd_decode cmd_control cmd_write cmd_retire cmd_ranges cmd_queue \
	feed_walk feed_reader feed_pick feed_launch feed_skew feed_wt feed_wtcol \
	spad pe pe_col colred_col colred_col_large acc_slice acc_slice_large \
	vpu_intake vpu_vec vpu_rd vpu_issue vpu_lane_in vpu_lane_out vpu_reduce vpu_out \
	sfu_reduce sfu_operands cordic_stage sfu_round

# units of up to 40,000 cells, whole
pnr_design_regs := jm_regs
pnr_params_regs := $(PNR_SMALL)
pnr_design_sb := jm_sb
pnr_params_sb := ENTRIES jm_cmd_pkg::SB_ENTRIES RESERVED jm_cmd_pkg::SB_RESERVED \
	ID_W jm_pkg::CMD_ID_W REGION_W jm_cmd_pkg::REGION_W ADDR_W jm_pkg::SPAD_ADDR_W \
	RELEASES jm_cmd_pkg::SB_RELEASE_PORTS
pnr_design_axi_mst := jm_axi_mst
pnr_params_axi_mst := $(PNR_SMALL)
pnr_design_axi_mst_large := jm_axi_mst
pnr_params_axi_mst_large := $(PNR_LARGE)
# 3,702 pins need a perimeter of 355 um, and 40% utilization gives 279 um
pnr_flow_axi_mst_large := CORE_UTILIZATION=20
pnr_design_seq := jm_seq
pnr_params_seq := $(PNR_SMALL)
pnr_design_seq_large := jm_seq
pnr_params_seq_large := $(PNR_LARGE)
pnr_design_spad := jm_spad
pnr_params_spad := $(PNR_SMALL)

# DMA, by file, because its read engine alone is past 40,000 cells. One intake
# stands for the two
pnr_design_dma_intake := jm_dma_intake
pnr_design_dma_agen_rd := jm_dma_agen
pnr_params_dma_agen_rd := $(PNR_SMALL)
pnr_design_dma_agen_wr := jm_dma_agen
pnr_params_dma_agen_wr := $(PNR_SMALL) BURST_BYTES 512
pnr_design_dma_rd_pack := jm_dma_rd_pack
pnr_params_dma_rd_pack := $(PNR_SMALL)
pnr_design_dma_wr_pack := jm_dma_wr_pack
pnr_params_dma_wr_pack := $(PNR_SMALL)

# command processor, by file. The queue row is the DMA queue, the default type of
# jm_cmd_queue, because a type parameter cannot be set from the flow
pnr_design_cmd_fetch := jm_cmd_fetch
pnr_params_cmd_fetch := $(PNR_SMALL)
pnr_design_cmd_decode := jm_cmd_decode
pnr_params_cmd_decode := $(PNR_SMALL)
pnr_design_cmd_control := jm_cmd_control
pnr_design_cmd_write := jm_cmd_write
pnr_params_cmd_write := $(PNR_SMALL)
pnr_design_cmd_retire := jm_cmd_retire
pnr_design_cmd_ranges := jm_cmd_ranges
pnr_design_cmd_queue := jm_cmd_queue
pnr_params_cmd_queue := DEPTH jm_cmd_pkg::DMA_QUEUE_DEPTH

# feeder, by file. One walker and one reader stand for the three of each
pnr_design_feed_walk := jm_feed_walk
pnr_params_feed_walk := $(PNR_SMALL)
pnr_design_feed_reader := jm_feed_reader
pnr_params_feed_reader := $(PNR_SMALL) DEPTH 8
pnr_design_feed_pick := jm_feed_pick
pnr_params_feed_pick := $(PNR_SMALL)
pnr_design_feed_launch := jm_feed_launch
pnr_params_feed_launch := $(PNR_SMALL)
pnr_design_feed_skew := jm_feed_skew
pnr_params_feed_skew := $(PNR_SMALL)
pnr_design_feed_wt := jm_feed_wt
pnr_params_feed_wt := $(PNR_SMALL)
pnr_design_feed_wtcol := jm_feed_wtcol
pnr_params_feed_wtcol := $(PNR_SMALL)

# arrays, one of their repeated parts
pnr_design_pe := jm_pe
pnr_params_pe := FP4_LANE 0
pnr_design_pe_col := jm_pe_col
pnr_params_pe_col := $(PNR_SMALL)
pnr_design_colred_col := jm_colred_col
pnr_params_colred_col := $(PNR_SMALL) COL 0
pnr_design_colred_col_large := jm_colred_col
pnr_params_colred_col_large := $(PNR_LARGE) COL 0
pnr_design_acc_slice := jm_acc_slice
pnr_params_acc_slice := $(PNR_SMALL)
pnr_design_acc_slice_large := jm_acc_slice
pnr_params_acc_slice_large := $(PNR_LARGE)

# post-processor outside its special-function lanes, with the parameters that the
# small build's jm_vpu passes down (16 columns, 4 lanes, 32-byte lines of a 256 KiB
# scratchpad). One input lane stands for the four
pnr_vpu_lines := LANES 4 LINE_BYTES 32 LINE_ADDR_W 13
pnr_design_vpu_intake := jm_vpu_intake
pnr_params_vpu_intake := $(PNR_SMALL)
pnr_design_vpu_vec := jm_vpu_vec
pnr_params_vpu_vec := COLS 16 $(pnr_vpu_lines)
pnr_design_vpu_rd := jm_vpu_rd
pnr_params_vpu_rd := $(PNR_SMALL)
pnr_design_vpu_issue := jm_vpu_issue
pnr_params_vpu_issue := $(PNR_SMALL)
# 2,034 pins need a perimeter of 196 um, and 40% utilization gives 162 um
pnr_flow_vpu_issue := CORE_UTILIZATION=25
pnr_design_vpu_lane_in := jm_vpu_lane_in
# the output lanes with their row reduction are 59,448 cells, so one lane and the
# reduction are laid out apart. One output lane stands for the four
pnr_design_vpu_lane_out := jm_vpu_lane_out
pnr_design_vpu_reduce := jm_vpu_reduce
pnr_params_vpu_reduce := LANES 4
pnr_design_vpu_out := jm_vpu_out
pnr_params_vpu_out := $(PNR_SMALL) $(pnr_vpu_lines) SLOT_BITS 3 BEAT_DEPTH jm_vpu_pkg::BEAT_DEPTH
# the write address of the beat queue's register files missed hold by 13 ps at BC after
# routing, so hold is repaired with a margin of 20 ps
pnr_flow_vpu_out := HOLD_SLACK_MARGIN=20

# special-function lane, by part. One CORDIC stage stands for the 73
pnr_design_sfu_reduce := jm_sfu_reduce
pnr_design_sfu_operands := jm_sfu_operands
pnr_design_cordic_stage := jm_sfu_stage
pnr_params_cordic_stage := ITERATION 1
pnr_design_sfu_round := jm_sfu_round

# storage arrays past 40,000 cells, with fewer or narrower entries through a module
# parameter whose default is the product's size
PNR_UNITS += dma_wr_buf vpu_src feed_tpose
pnr_design_dma_wr_buf := jm_dma_wr_buf
pnr_params_dma_wr_buf := $(PNR_SMALL) BUFFER_BEATS 6
pnr_design_vpu_src := jm_vpu_src
pnr_params_vpu_src := $(pnr_vpu_lines) HOLD_LINES jm_vpu_pkg::HOLD_LINES DEPTH 2
pnr_design_feed_tpose := jm_feed_tpose
pnr_params_feed_tpose := $(PNR_SMALL) LINE_BYTES 8

# the logic of the split units outside the rows above, each parent with its children
# that have rows of their own removed, their connections becoming ports of the row.
# The command processor keeps its three engine queues, so the DMA queue is also in
# cmd_queue
PNR_UNITS += cmd dma dma_rd dma_wr feed pe_array colred acc vpu vpu_lanes_out reset_sync

# a cut row has a port for every connection to its removed children, more than the edge
# of a die at 40% utilization can take. A pin takes 0.096 um of edge on one layer, and the
# figures below give the pins of each row a quarter more edge than that. The rows under
# 20% place their pins on two layers of each direction, which halves the edge they need.
# At 1.5% and one layer, the detailed router of acc grew past 23 GB on its 190 um core
CUT_PIN_LAYERS := IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7"
pnr_flow_cmd := CORE_UTILIZATION=14 $(CUT_PIN_LAYERS)
pnr_flow_dma := CORE_UTILIZATION=40 $(CUT_PIN_LAYERS)
pnr_flow_feed := CORE_UTILIZATION=6 $(CUT_PIN_LAYERS)
pnr_flow_pe_array := CORE_UTILIZATION=4 $(CUT_PIN_LAYERS)
pnr_flow_colred := CORE_UTILIZATION=1.6 $(CUT_PIN_LAYERS)
pnr_flow_acc := CORE_UTILIZATION=6 $(CUT_PIN_LAYERS)
pnr_flow_vpu := CORE_UTILIZATION=18 $(CUT_PIN_LAYERS)
pnr_flow_vpu_lanes_out := CORE_UTILIZATION=20

pnr_design_cmd := jm_cmd
pnr_params_cmd := $(PNR_SMALL)
pnr_cut_cmd := jm_cmd_fetch jm_cmd_decode jm_cmd_write jm_cmd_control jm_cmd_retire \
	jm_cmd_ranges

pnr_design_dma := jm_dma
pnr_params_dma := $(PNR_SMALL)
pnr_cut_dma := jm_dma_rd jm_dma_wr
pnr_design_dma_rd := jm_dma_rd
pnr_params_dma_rd := $(PNR_SMALL)
pnr_cut_dma_rd := jm_dma_intake jm_dma_agen jm_dma_rd_pack
pnr_design_dma_wr := jm_dma_wr
pnr_params_dma_wr := $(PNR_SMALL)
pnr_cut_dma_wr := jm_dma_intake jm_dma_agen jm_dma_wr_pack jm_dma_wr_buf

pnr_design_feed := jm_feed
pnr_params_feed := $(PNR_SMALL)
pnr_cut_feed := jm_feed_walk jm_feed_reader jm_feed_tpose jm_feed_pick jm_feed_wt \
	jm_feed_wtcol jm_feed_launch jm_feed_skew

pnr_design_pe_array := jm_pe_array
pnr_params_pe_array := $(PNR_SMALL)
pnr_cut_pe_array := jm_pe_col
pnr_design_colred := jm_colred
pnr_params_colred := $(PNR_SMALL)
pnr_cut_colred := jm_colred_col
pnr_design_acc := jm_acc
pnr_params_acc := $(PNR_SMALL)
pnr_cut_acc := jm_acc_slice

pnr_design_vpu := jm_vpu
pnr_params_vpu := $(PNR_SMALL)
pnr_cut_vpu := jm_vpu_intake jm_vpu_vec jm_vpu_src jm_vpu_rd jm_vpu_issue jm_vpu_lane_in \
	jm_sfu jm_vpu_lanes_out jm_vpu_out
pnr_design_vpu_lanes_out := jm_vpu_lanes_out
pnr_params_vpu_lanes_out := $(PNR_SMALL)
pnr_cut_vpu_lanes_out := jm_vpu_lane_out jm_vpu_reduce

pnr_design_reset_sync := jm_reset_sync
# two flops on a die of 40% utilization leave no legal site beside the tap cells
pnr_flow_reset_sync := CORE_UTILIZATION=2

PNR_SOURCES = syn/config.mk syn/jm_mxu.sdc syn/flist.py syn/pnr_corners.tcl syn/cut_units.tcl \
	$(shell python3 syn/flist.py syn/macros.f rtl/jm_mxu.f)

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS)) \
	$(addprefix pnr-iopath-,$(PNR_UNITS))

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

# the file list is expanded once here and handed to the flow. config.mk expands it
# with a shell call at every reference, which the flow makes about 30 times for each
# of its steps and recipe lines, and that took 8 to 10 minutes of every layout
PNR_VERILOG_FILES = $(addprefix $(CURDIR)/,$(shell python3 syn/flist.py syn/macros.f rtl/jm_mxu.f))

# the flow runs as a separate make, so this make's variables must not leak into it.
# The route database is asked for first, because the flow has no rule of its own for
# the global route SDC that the final report needs. The GDS is not written
pnr_flow_make = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp $(3) \
	$(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(2) JM_VARIANT=$(1) \
	VERILOG_FILES="$(PNR_VERILOG_FILES)" \
	JM_DESIGN=$(pnr_design_$(1)) JM_PARAMS="$(pnr_params_$(1))" JM_CUT="$(pnr_cut_$(1))" \
	NUM_CORES=$(PNR_CORES) POST_FINAL_REPORT_TCL=$(abspath syn/pnr_corners.tcl) $(pnr_flow_$(1))

# glibc gives every router thread heap arenas of its own, which keep freed memory, so
# detailed routing and the steps after it run with two to hold down the router's peak
# on a shared machine. The steps up to global routing stay near 1 GB, and with two
# arenas the pin access of global routing spent about half of its time in malloc and
# on the arena locks, so they run with glibc's own arenas
pnr_flow = $(call pnr_flow_make,$(1),$(PNR_WORK)) $(PNR_RESULTS)/$(1)/5_1_grt.odb && \
	$(call pnr_flow_make,$(1),$(PNR_WORK),MALLOC_ARENA_MAX=2) \
	$(PNR_RESULTS)/$(1)/5_route.odb $(PNR_LOGS)/$(1)/6_report.log $(PNR_RESULTS)/$(1)/6_final.sdc

$(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit).done): $(PNR_DIR)/%.done: $(PNR_SOURCES)
	@mkdir -p $(PNR_DIR)
	@echo "pnr $*: $(pnr_design_$*) $(pnr_params_$*)$(if $(pnr_cut_$*), without $(pnr_cut_$*))"
	@rm -rf $(PNR_RESULTS)/$* $(PNR_REPORTS)/$* $(PNR_LOGS)/$* $(PNR_WORK)/objects/asap7/jm_mxu/$*
	@rm -f $(PNR_DIR)/$*.time
	@{ git rev-parse --short HEAD; git diff --quiet HEAD -- rtl syn ':!*.rst' || echo modified; } | \
	  paste -sd ' ' > $(PNR_DIR)/$*.commit
	@start=$$(date +%s); status=0; \
	  { $(call pnr_flow,$*); } > $(PNR_DIR)/$*.flow.log 2>&1 || status=$$?; \
	  echo "wall_s $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*.time; \
	  echo "threads $(PNR_CORES)" >> $(PNR_DIR)/$*.time; \
	  if [ $$status -ne 0 ]; then tail -30 $(PNR_DIR)/$*.flow.log; exit 1; fi
	@mv $(PNR_DIR)/$*.commit $@

# the flow's synthesis of a row alone, in a work folder apart from the layouts, to size
# a row without laying it out
PNR_SYNTH_DIR := $(BUILD_DIR)/pnr-synth
PNR_SYNTH_WORK := $(abspath $(PNR_SYNTH_DIR)/flow)

$(foreach unit,$(PNR_UNITS),$(eval pnr-synth-$(unit): $(PNR_SYNTH_DIR)/$(unit).cells ; \
	@python3 syn/pnr_report.py --dir $(PNR_SYNTH_DIR) --synth $(unit) --cut "$(pnr_cut_$(unit))"))

$(foreach unit,$(PNR_UNITS),$(PNR_SYNTH_DIR)/$(unit).cells): $(PNR_SYNTH_DIR)/%.cells: $(PNR_SOURCES)
	@mkdir -p $(PNR_SYNTH_DIR)
	@echo "pnr-synth $*: $(pnr_design_$*) $(pnr_params_$*)$(if $(pnr_cut_$*), without $(pnr_cut_$*))"
	@rm -rf $(PNR_SYNTH_WORK)/*/asap7/jm_mxu/$*
	@{ git rev-parse --short HEAD; git diff --quiet HEAD -- rtl syn ':!*.rst' || echo modified; } | \
	  paste -sd ' ' > $(PNR_SYNTH_DIR)/$*.commit
	@$(call pnr_flow_make,$*,$(PNR_SYNTH_WORK)) $(PNR_SYNTH_WORK)/results/asap7/jm_mxu/$*/1_2_yosys.v \
	  > $(PNR_SYNTH_DIR)/$*.flow.log 2>&1 || { tail -30 $(PNR_SYNTH_DIR)/$*.flow.log; exit 1; }
	@mv $(PNR_SYNTH_DIR)/$*.commit $@

# the longest path from an input port to an output port of a row, on the netlist of its
# flow synthesis without wires at WC, against what the port budget leaves such a path
$(foreach unit,$(PNR_UNITS),$(eval pnr-iopath-$(unit): $(PNR_SYNTH_DIR)/$(unit).cells syn/pnr_iopath.tcl ; \
	@JM_LIBERTY="$(SYN_LIBERTY)" JM_SDC=$(abspath syn/jm_mxu.sdc) JM_ROW=$(unit) \
	  JM_DESIGN=$(pnr_design_$(unit)) JM_NETLIST=$(PNR_SYNTH_WORK)/results/asap7/jm_mxu/$(unit)/1_2_yosys.v \
	  $(STA) -no_init -no_splash -exit syn/pnr_iopath.tcl > $(PNR_SYNTH_DIR)/$(unit).iopath.log 2>&1 || \
	  { tail -20 $(PNR_SYNTH_DIR)/$(unit).iopath.log; exit 1; } ; \
	grep "^pnr-iopath $(unit): " $(PNR_SYNTH_DIR)/$(unit).iopath.log || \
	  { echo "pnr-iopath $(unit): no result in $(PNR_SYNTH_DIR)/$(unit).iopath.log"; exit 1; }))
