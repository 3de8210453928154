# command processor: decode, dispatch and retirement of jm_cmd with stand-ins for fetch, decode,
# the engines and the scoreboard, bounded proofs
CMD_FORMAL_DIR := dv/unit/cmd/formal
CMD_FORMAL_TASKS := order cover stop
CMD_FORMAL_DEPTH = $(shell sed -n "s/^$(1): depth //p" $(CMD_FORMAL_DIR)/cmd.sby)

# every task runs, and the target fails if any of them does not pass
.PHONY: formal-cmd
formal-cmd:
	@mkdir -p $(BUILD_DIR)/unit-cmd-formal
	@status=0; \
	for task in $(CMD_FORMAL_TASKS); do \
	  log=$(BUILD_DIR)/unit-cmd-formal/$$task.log; \
	  rm -rf $(CURDIR)/$(BUILD_DIR)/unit-cmd-formal/$$task; \
	  (cd $(CMD_FORMAL_DIR) && sby -f cmd.sby -d $(CURDIR)/$(BUILD_DIR)/unit-cmd-formal/$$task $$task) \
	    > $$log 2>&1 || true; \
	  if grep -q "DONE (PASS" $$log; then \
	    case $$task in \
	      order) echo "formal-cmd order: bounded proof, depth $(call CMD_FORMAL_DEPTH,order) cycles";; \
	      stop) echo "formal-cmd stop: bounded proof, depth $(call CMD_FORMAL_DEPTH,stop) cycles";; \
	      cover) echo "formal-cmd cover: every cover reached within $(call CMD_FORMAL_DEPTH,cover) cycles";; \
	    esac; \
	  else \
	    echo "formal-cmd $$task: FAIL"; \
	    grep -E "failed assertion|counterexample trace|cover statement .* not reached|ERROR" $$log | head -n 10; \
	    status=1; \
	  fi; \
	  grep -E "summary: (engine|Elapsed clock)|DONE" $$log; \
	done; \
	exit $$status
