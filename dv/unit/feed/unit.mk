# sequencer and feeder unit test, both builds

UNIT_TESTS += test-feed

FEED_SEEDS := 1 2 3
COVERAGE_FILES += $(foreach build,$(BUILDS),$(foreach seed,$(FEED_SEEDS),$(BUILD_DIR)/unit-feed-$(build)/seed$(seed).dat))
FEED_SRC := rtl/jm_pkg.sv rtl/common/jm_fifo.sv -f rtl/seq/seq.f -f rtl/feed/feed.f \
	-f dv/sva/feed.f dv/unit/feed/tb_feed.sv

.PHONY: test-feed lint-feed test-feed-large test-feed-small build-feed-large build-feed-small

test-feed: lint-feed test-feed-large test-feed-small

# each top is linted with its own file list, so that unused package items of the other unit
# do not count
lint-feed:
	@for build in $(build_value_large) $(build_value_small); do \
	  for unit in seq feed; do \
	    echo "lint-feed jm_$$unit build $$build"; \
	    $(VERILATOR) --quiet --lint-only $(VERILATOR_WARN) dv/unit/feed/lint.vlt rtl/jm_pkg.sv \
	      rtl/common/jm_fifo.sv -f rtl/$$unit/$$unit.f --top-module jm_$$unit \
	      -GBUILD=$$build || exit 1; \
	  done; \
	done

$(BUILD_DIR)/unit-feed-large/Vtb_feed $(BUILD_DIR)/unit-feed-small/Vtb_feed: \
		$(BUILD_DIR)/unit-feed-%/Vtb_feed: verilator-force
	@mkdir -p $(@D)
	@echo "test-feed $*: build"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing -Wno-fatal --top-module tb_feed \
	  -GBUILD=$(build_value_$*) --Mdir $(@D) -o Vtb_feed $(FEED_SRC) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

build-feed-large build-feed-small: build-feed-%: $(BUILD_DIR)/unit-feed-%/Vtb_feed

test-feed-large test-feed-small: test-feed-%: $(BUILD_DIR)/unit-feed-%/Vtb_feed
	@status=0; \
	for seed in $(FEED_SEEDS); do \
	  echo "test-feed $*: seed $$seed"; \
	  $(BUILD_DIR)/unit-feed-$*/Vtb_feed +seed=$$seed $(call unit_random_start,$$seed) \
	    +verilator+coverage+file+$(BUILD_DIR)/unit-feed-$*/seed$$seed.dat \
	    > $(BUILD_DIR)/unit-feed-$*/seed$$seed.log 2>&1 \
	    || status=1; \
	  grep -E "^(ERROR|PASS|FAIL|rows|request|first|scaled|%Error|\[)" $(BUILD_DIR)/unit-feed-$*/seed$$seed.log | head -n 30; \
	  $(call unit_fail_fast,status); \
	done; \
	exit $$status
