CTRL_SEEDS := 1 29 4711
CTRL_TB_DIR := dv/unit/ctrl
CTRL_SOURCES := rtl/jm_pkg.sv rtl/common/jm_fifo.sv -f rtl/regs/regs.f -f rtl/cmd/cmd.f \
	-f rtl/axi/axi.f dv/sva/jm_fifo_chk.sv dv/sva/jm_fifo_bind.sv -f dv/sva/ctrl.f \
	$(CTRL_TB_DIR)/jm_ctrl_tb_mem.sv $(CTRL_TB_DIR)/jm_ctrl_tb_engines.sv \
	$(CTRL_TB_DIR)/jm_ctrl_tb.sv

.PHONY: test-ctrl
UNIT_TESTS += test-ctrl

test-ctrl:
	@for build in $(BUILDS); do \
	  dir=$(BUILD_DIR)/unit-ctrl-$$build; \
	  mkdir -p $$dir; \
	  value=0; [ $$build = small ] && value=1; \
	  echo "build ctrl $$build"; \
	  $(VERILATOR) --binary --timing $(VERILATOR_SIM_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	    -I$(CTRL_TB_DIR) --Mdir $$dir --top-module jm_ctrl_tb -GBUILD=$$value \
	    $(CTRL_SOURCES) > $$dir.log 2>&1 || { tail -20 $$dir.log; exit 1; }; \
	  for seed in $(CTRL_SEEDS); do \
	    echo "run ctrl $$build seed $$seed"; \
	    $$dir/Vjm_ctrl_tb +seed=$$seed > $$dir/run-$$seed.log 2>&1 || \
	      { grep -m20 -E 'FAIL|Error' $$dir/run-$$seed.log; exit 1; }; \
	    grep -E "^(PASS|FAIL)" $$dir/run-$$seed.log; \
	  done; \
	done
