# hierarchical synthesis and static timing of both builds, ASAP7 slow corner

FLOW_HOME ?= /opt/orfs/flow
STA ?= sta

SYN_DIR := $(BUILD_DIR)/synth
SYN_WORK := $(abspath $(SYN_DIR)/flow)
SYN_RESULTS := $(SYN_WORK)/results/asap7/jm_mxu
SYN_REPORTS := $(SYN_WORK)/reports/asap7/jm_mxu
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBERTY := $(addprefix $(SYN_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	fakeram7_256x256.lib fakeregfile_128x64.lib)

# The file list is expanded once here, for the prerequisites and for the flow. config.mk
# would expand it with a shell call at every reference, many times in each flow step.
SYN_VERILOG_FILES := $(shell python3 syn/flist.py syn/macros.f rtl/jm_mxu.f)
SYN_SOURCES := syn/config.mk syn/jm_mxu.sdc syn/flist.py syn/keep_units.tcl $(SYN_VERILOG_FILES)

# blocks timed on their own, then as timing models inside the tops
SYN_UNITS := pe fp32_add colred_col_large colred_col_small acc_slice_large acc_slice_small
SYN_TOPS := top_large top_small

syn_design_pe := jm_pe
syn_params_pe := FP4_LANE 0
syn_design_fp32_add := jm_fp32_add
syn_design_colred_col_large := jm_colred_col
syn_params_colred_col_large := BUILD jm_pkg::JM_BUILD_LARGE COL 0
syn_design_colred_col_small := jm_colred_col
syn_params_colred_col_small := BUILD jm_pkg::JM_BUILD_SMALL COL 0
syn_design_acc_slice_large := jm_acc_slice
syn_params_acc_slice_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_design_acc_slice_small := jm_acc_slice
syn_params_acc_slice_small := BUILD jm_pkg::JM_BUILD_SMALL

# Instances whose parameters give another circuit have a netlist and a module of their
# own, and the tops pick it by the parameter. Columns 8 to 15 of the small reduction are
# the upper halves of folded pairs, and the large array's PEs of rows 16 to 31 and 48 to
# 63 add their FP4 sums into the second FP4 lane.
SYN_UNITS += colred_col_small_upper pe_fp4_lane1
syn_design_colred_col_small_upper := jm_colred_col
syn_params_colred_col_small_upper := BUILD jm_pkg::JM_BUILD_SMALL COL 8
syn_module_colred_col_small_upper := jm_colred_col_upper
syn_select_colred_col_small_upper := COL 8 15
syn_design_pe_fp4_lane1 := jm_pe
syn_params_pe_fp4_lane1 := FP4_LANE 1
syn_module_pe_fp4_lane1 := jm_pe_fp4_lane1
syn_select_pe_fp4_lane1 := FP4_LANE 1 1

SYN_UNITS += cordic_stage sfu_lane sb
syn_design_cordic_stage := jm_sfu_stage
syn_params_cordic_stage := ITERATION 1
syn_design_sfu_lane := jm_sfu_lane
syn_design_sb := jm_sb
syn_params_sb := ENTRIES jm_cmd_pkg::SB_ENTRIES RESERVED jm_cmd_pkg::SB_RESERVED \
	REGION_W jm_cmd_pkg::REGION_W RELEASES jm_cmd_pkg::SB_RELEASE_PORTS

# the feeder's flop buffers and the post-processor are blocks of the tops, each
# mapped once, because ABC took hours over them inside the large top
SYN_UNITS += feed_tpose_large feed_tpose_small feed_wtcol_large feed_wtcol_small
syn_design_feed_tpose_large := jm_feed_tpose
syn_params_feed_tpose_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_design_feed_tpose_small := jm_feed_tpose
syn_params_feed_tpose_small := BUILD jm_pkg::JM_BUILD_SMALL
syn_design_feed_wtcol_large := jm_feed_wtcol
syn_params_feed_wtcol_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_design_feed_wtcol_small := jm_feed_wtcol
syn_params_feed_wtcol_small := BUILD jm_pkg::JM_BUILD_SMALL

# a post-processor reads its special-function lanes as timing models, like a top
SYN_UNITS += vpu_large vpu_small
syn_design_vpu_large := jm_vpu
syn_params_vpu_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_design_vpu_small := jm_vpu
syn_params_vpu_small := BUILD jm_pkg::JM_BUILD_SMALL
syn_blocks_vpu_large := sfu_lane:jm_sfu_lane
syn_blocks_vpu_small := sfu_lane:jm_sfu_lane

# units that the tops synthesize as ordinary logic, timed alone with the SDC on every port
SYN_UNITS += cmd_small cmd_large seq_small seq_large dma_small dma_large feed_small feed_large
syn_design_cmd_small := jm_cmd
syn_params_cmd_small := BUILD jm_pkg::JM_BUILD_SMALL
syn_design_cmd_large := jm_cmd
syn_params_cmd_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_design_seq_small := jm_seq
syn_params_seq_small := BUILD jm_pkg::JM_BUILD_SMALL
syn_design_seq_large := jm_seq
syn_params_seq_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_design_dma_small := jm_dma
syn_params_dma_small := BUILD jm_pkg::JM_BUILD_SMALL
syn_design_dma_large := jm_dma
syn_params_dma_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_design_feed_small := jm_feed
syn_params_feed_small := BUILD jm_pkg::JM_BUILD_SMALL
syn_design_feed_large := jm_feed
syn_params_feed_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_blocks_feed_small := feed_tpose_small:jm_feed_tpose feed_wtcol_small:jm_feed_wtcol
syn_blocks_feed_large := feed_tpose_large:jm_feed_tpose feed_wtcol_large:jm_feed_wtcol

# The buffers are flops behind one wide read multiplexer. ABC's speed script, five
# rounds of restructuring, had not mapped the large transpose after 35 minutes on a
# loaded machine, so the buffers take the area script, a single mapping pass.
SYN_ABC_AREA := feed_tpose_large feed_tpose_small feed_wtcol_large feed_wtcol_small

# a lane holds 73 CORDIC stages, which ABC maps one at a time, and the feeder and
# the post-processor map their submodules one at a time too
SYN_KEEP := $(SYN_TOPS) sfu_lane feed_small feed_large vpu_small vpu_large

syn_blocks_top_large := pe:jm_pe pe_fp4_lane1:jm_pe_fp4_lane1 colred_col_large:jm_colred_col \
	acc_slice_large:jm_acc_slice feed_tpose_large:jm_feed_tpose feed_wtcol_large:jm_feed_wtcol \
	vpu_large:jm_vpu
syn_blocks_top_small := pe:jm_pe colred_col_small:jm_colred_col \
	colred_col_small_upper:jm_colred_col_upper acc_slice_small:jm_acc_slice \
	feed_tpose_small:jm_feed_tpose feed_wtcol_small:jm_feed_wtcol vpu_small:jm_vpu
syn_design_top_large := jm_mxu_top
syn_params_top_large := BUILD jm_pkg::JM_BUILD_LARGE
syn_design_top_small := jm_mxu_top
syn_params_top_small := BUILD jm_pkg::JM_BUILD_SMALL

syn_block_units = $(foreach block,$(syn_blocks_$(1)),$(word 1,$(subst :, ,$(block))))
syn_block_designs = $(foreach block,$(syn_blocks_$(1)),$(word 2,$(subst :, ,$(block))))
syn_space := $(subst ,, )
syn_module = $(or $(syn_module_$(1)),$(syn_design_$(1)))
syn_block_rtl = $(sort $(foreach unit,$(call syn_block_units,$(1)),$(syn_design_$(unit))))
syn_variants = $(foreach unit,$(call syn_block_units,$(1)),$(if $(syn_select_$(unit)),--variant \
	$(syn_design_$(unit))=$(syn_module_$(unit)):$(subst $(syn_space),:,$(syn_select_$(unit)))))

.PHONY: synth

# the tops take longest, so their netlists are started first
synth: $(foreach top,$(SYN_TOPS),$(SYN_DIR)/$(top).v) \
		$(foreach name,$(SYN_UNITS) $(SYN_TOPS),$(SYN_DIR)/$(name).sta)
	@python3 syn/report.py --dir $(SYN_DIR) --units $(SYN_UNITS) --tops $(SYN_TOPS) \
	  $(foreach name,$(SYN_UNITS) $(SYN_TOPS),$(foreach block,$(syn_blocks_$(name)),--block $(name)=$(block)))

# wall time and peak memory of every run go to <name>.flow.time and <name>.sta.time

# the flow runs as a separate make, so this make's variables must not leak into it.
# It stops at the netlist, because its database step cannot read the parameter lists
# that Yosys writes on black-box instances, and strip_params.py removes them for OpenSTA
syn_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) JM_VARIANT=$(1) \
	VERILOG_FILES="$(addprefix $(CURDIR)/,$(SYN_VERILOG_FILES))" \
	JM_DESIGN=$(syn_design_$(1)) JM_PARAMS="$(syn_params_$(1))" \
	JM_BLACKBOXES="$(call syn_block_rtl,$(1))" \
	JM_KEEP_UNITS=$(if $(filter $(1),$(SYN_KEEP)),1,0) \
	ABC_AREA=$(if $(filter $(1),$(SYN_ABC_AREA)),1,0) $(SYN_RESULTS)/$(1)/1_2_yosys.v

syn_netlist_rule = \
	@mkdir -p $(SYN_DIR); \
	echo "synth $*: yosys"; \
	rm -rf $(SYN_RESULTS)/$* $(SYN_REPORTS)/$* $(SYN_WORK)/logs/asap7/jm_mxu/$*; \
	/usr/bin/time -v -o $(SYN_DIR)/$*.flow.time $(call syn_flow,$*) > $(SYN_DIR)/$*.flow.log 2>&1 || { tail -30 $(SYN_DIR)/$*.flow.log; exit 1; }; \
	python3 syn/strip_params.py $(SYN_RESULTS)/$*/1_2_yosys.v $@ $(call syn_block_rtl,$*) \
	  $(call syn_variants,$*) $(if $(syn_module_$*),--rename $(syn_design_$*)=$(syn_module_$*))

syn_sta_rule = \
	@echo "synth $*: sta"; \
	JM_LIBERTY="$(SYN_LIBERTY) $(2)" JM_NETLIST=$< JM_DESIGN=$(call syn_module,$*) \
	  JM_BLOCKS="$(call syn_block_designs,$*)" \
	  JM_SDC=syn/jm_mxu.sdc JM_REPORT=$(SYN_DIR)/$*.sta.tmp JM_PATHS=$(SYN_DIR)/$*.paths \
	  JM_MODEL=$(1) /usr/bin/time -v -o $(SYN_DIR)/$*.sta.time $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_DIR)/$*.sta.log 2>&1 || \
	  { tail -30 $(SYN_DIR)/$*.sta.log; exit 1; }; \
	mv $(SYN_DIR)/$*.sta.tmp $@

$(foreach name,$(SYN_UNITS) $(SYN_TOPS),$(SYN_DIR)/$(name).v): $(SYN_DIR)/%.v: $(SYN_SOURCES)
	$(syn_netlist_rule)

# the tops, and a unit with blocks, read them as timing models written by the unit runs
.SECONDEXPANSION:
$(foreach unit,$(SYN_UNITS),$(SYN_DIR)/$(unit).sta): $(SYN_DIR)/%.sta: $(SYN_DIR)/%.v \
		syn/sta.tcl syn/jm_mxu.sdc $$(foreach unit,$$(call syn_block_units,$$*),$(SYN_DIR)/$$(unit).sta)
	$(call syn_sta_rule,$(SYN_DIR)/$*.lib,$(foreach unit,$(call syn_block_units,$*),$(SYN_DIR)/$(unit).lib))

$(foreach top,$(SYN_TOPS),$(SYN_DIR)/$(top).sta): $(SYN_DIR)/%.sta: $(SYN_DIR)/%.v \
		syn/sta.tcl syn/jm_mxu.sdc $$(foreach unit,$$(call syn_block_units,$$*),$(SYN_DIR)/$$(unit).sta)
	$(call syn_sta_rule,,$(foreach unit,$(call syn_block_units,$*),$(SYN_DIR)/$(unit).lib))

# Units whose RTLIL at SYN_SAME_BASE is that of the work tree, so that their netlists and
# timing models from a run of that commit can be reused
SYN_SAME_BASE ?=
SYN_SAME_JOBS ?= 2

.PHONY: synth-same
synth-same:
	@[ -n "$(SYN_SAME_BASE)" ] || { echo "synth-same: SYN_SAME_BASE names no commit"; exit 1; }
	@rm -rf $(SYN_DIR)/same
	@mkdir -p $(SYN_DIR)/same/base
	@git archive $(SYN_SAME_BASE) rtl syn | tar -x -C $(SYN_DIR)/same/base
	@python3 syn/same_rtlil.py --base $(SYN_DIR)/same/base --dir $(SYN_DIR)/same \
	  --label "$$(git rev-parse --short $(SYN_SAME_BASE))" --jobs $(SYN_SAME_JOBS) --yosys $(YOSYS) \
	  $(foreach name,$(SYN_UNITS),--unit "$(name)|$(syn_design_$(name))|$(syn_params_$(name))|$(call syn_block_rtl,$(name))")
