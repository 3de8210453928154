UNIT_TESTS += test-spad

# jm_pkg has a struct field named abort
SPAD_UNIT_WAIVERS := -Wno-SYMRSVDWORD
SPAD_UNIT_SEEDS := 1 2 3
SPAD_UNIT_FILES := rtl/jm_pkg.sv -f rtl/spad/spad.f -f dv/models/spad_models.f -f dv/sva/spad.f \
	dv/unit/spad/tb_spad.sv dv/unit/spad/tb_main.cpp
SPAD_RAM_SHAPES := 70x600 512x1024
SPAD_RAM_FILES := rtl/spad/jm_ram_sp.sv -f dv/models/spad_models.f \
	dv/unit/spad/tb_ram_sp.sv dv/unit/spad/tb_main.cpp

.PHONY: test-spad

test-spad:
	@failed=0; \
	for shape in $(SPAD_RAM_SHAPES); do \
	  dir=$(BUILD_DIR)/unit-spad-ram/$$shape; \
	  mkdir -p $$dir; \
	  echo "jm_ram_sp $$shape: build"; \
	  $(VERILATOR) $(VERILATOR_SIM_FLAGS) --cc --exe --build --prefix Vtb --top-module tb_ram_sp \
	    -GWIDTH=$${shape%x*} -GDEPTH=$${shape#*x} -Mdir $$dir/obj -o Vtb \
	    $(SPAD_RAM_FILES) > $$dir/build.log 2>&1 || { cat $$dir/build.log; exit 1; }; \
	  echo "jm_ram_sp $$shape: seed 1"; \
	  if $$dir/obj/Vtb +verilator+seed+1 > $$dir/seed1.log 2>&1; then \
	    tail -n 3 $$dir/seed1.log; \
	  else \
	    tail -n 30 $$dir/seed1.log; \
	    echo "jm_ram_sp $$shape: seed 1 FAILED"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	for build in $(BUILDS); do \
	  case $$build in large) value=$(build_value_large) ;; *) value=$(build_value_small) ;; esac; \
	  dir=$(BUILD_DIR)/unit-spad-$$build; \
	  mkdir -p $$dir; \
	  echo "spad $$build: build"; \
	  $(VERILATOR) $(VERILATOR_SIM_FLAGS) --cc --exe --build --prefix Vtb $(SPAD_UNIT_WAIVERS) \
	    --top-module tb_spad -GBUILD=$$value -Mdir $$dir/obj -o Vtb \
	    $(SPAD_UNIT_FILES) > $$dir/build.log 2>&1 || { cat $$dir/build.log; exit 1; }; \
	  for seed in $(SPAD_UNIT_SEEDS); do \
	    echo "spad $$build: seed $$seed"; \
	    if $$dir/obj/Vtb +verilator+seed+$$seed > $$dir/seed$$seed.log 2>&1; then \
	      tail -n 16 $$dir/seed$$seed.log; \
	    else \
	      tail -n 30 $$dir/seed$$seed.log; \
	      echo "spad $$build: seed $$seed FAILED"; \
	      failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "spad: $$failed failed runs"; \
	test $$failed -eq 0

# wait bounds of one arbiter, proved with SymbiYosys outside the unit tests
.PHONY: formal-spad

formal-spad:
	@for task in prove cover; do \
	  rm -rf $(CURDIR)/$(BUILD_DIR)/unit-spad-formal/$$task; \
	  mkdir -p $(CURDIR)/$(BUILD_DIR)/unit-spad-formal; \
	  (cd dv/unit/spad/formal && sby -f spad_arb.sby -d $(CURDIR)/$(BUILD_DIR)/unit-spad-formal/$$task $$task) \
	    > $(BUILD_DIR)/unit-spad-formal/$$task.log 2>&1 || { tail -n 20 $(BUILD_DIR)/unit-spad-formal/$$task.log; exit 1; }; \
	  grep -E "summary|DONE" $(BUILD_DIR)/unit-spad-formal/$$task.log; \
	done
