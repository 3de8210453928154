# array utilization targets, outside CI

PERF_BUILDS ?= large small

.PHONY: perf

perf: $(foreach build,$(PERF_BUILDS),$(BUILD_DIR)/top-$(build)/jm_top_tb)
	dv/tests/run_perf.sh $(BUILD_DIR) dv/tests/perf.list $(PERF_BUILDS)
