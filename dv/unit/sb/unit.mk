# region scoreboard unit testbench

UNIT_TESTS += test-sb

SB_UNIT_DIR := dv/unit/sb
SB_UNIT_SOURCES := -f rtl/sb/sb.f dv/sva/jm_sb_shadow.sv dv/sva/jm_sb_chk.sv dv/sva/jm_sb_bind.sv \
	$(SB_UNIT_DIR)/tb_sb.sv
SB_UNIT_DEPS := $(wildcard rtl/sb/* dv/sva/jm_sb* $(SB_UNIT_DIR)/*.sv)
SB_SEEDS := 1 2 3

# dense: short addresses and a small table, so most ranges overlap and the table fills
# wide: the full scratchpad address and the table size of the top level
SB_CONFIGS := dense wide
COVERAGE_FILES += $(foreach config,$(SB_CONFIGS),$(foreach seed,$(SB_SEEDS),$(BUILD_DIR)/unit-sb-$(config)/seed$(seed).dat))
SB_PARAMS_dense := -GENTRIES=8 -GRESERVED=2 -GID_W=3 -GREGION_W=3 -GADDR_W=8 -GMAX_LEN=48
SB_PARAMS_wide := -GENTRIES=26 -GRESERVED=2 -GID_W=3 -GREGION_W=3 -GADDR_W=20 -GMAX_LEN=300000

$(BUILD_DIR)/unit-sb-dense/Vtb_sb $(BUILD_DIR)/unit-sb-wide/Vtb_sb: \
		$(BUILD_DIR)/unit-sb-%/Vtb_sb: $(SB_UNIT_DEPS)
	@mkdir -p $(@D)
	@echo "test-sb $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing -Wno-fatal --top-module tb_sb \
	  $(SB_PARAMS_$*) -Mdir $(@D) -o Vtb_sb $(SB_UNIT_SOURCES) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-sb build-sb
build-sb: $(foreach config,$(SB_CONFIGS),$(BUILD_DIR)/unit-sb-$(config)/Vtb_sb)

test-sb: $(foreach config,$(SB_CONFIGS),$(BUILD_DIR)/unit-sb-$(config)/Vtb_sb)
	@status=0; \
	$(foreach config,$(SB_CONFIGS), \
	  for seed in $(SB_SEEDS); do \
	    echo "test-sb $(config): seed $$seed"; \
	    $(BUILD_DIR)/unit-sb-$(config)/Vtb_sb +seed=$$seed $(call unit_random_start,$$seed) \
	      +verilator+coverage+file+$(BUILD_DIR)/unit-sb-$(config)/seed$$seed.dat \
	      > $(BUILD_DIR)/unit-sb-$(config)/seed$$seed.log 2>&1 || status=1; \
	    grep -E "^(ERROR|tb_sb|%Error|%Fatal|\[)" $(BUILD_DIR)/unit-sb-$(config)/seed$$seed.log \
	      | head -n 30; \
	    $(call unit_fail_fast,status); \
	  done;) \
	exit $$status
