# statistics forwarding: bounded proofs at narrow and full counter widths, and
# the cover traces that show the checks are reached
STATS_FORMAL_TASKS := narrow full cover
FORMAL_TIMEOUT ?= 600

.PHONY: formal-stats
formal-stats: $(addprefix formal-stats-,$(STATS_FORMAL_TASKS))

FORMAL_RUNS += formal-stats

$(addprefix formal-stats-,$(STATS_FORMAL_TASKS)): formal-stats-%:
	@rm -rf $(BUILD)/formal/stats_$* && mkdir -p $(BUILD)/formal
	@echo "formal stats $*"
	@cd formal/stats && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/stats_$* \
	  stats.sby $* > $(abspath $(BUILD))/formal/stats_$*.log 2>&1 \
	  || { tail -20 $(abspath $(BUILD))/formal/stats_$*.log; exit 1; }
	@grep -q 'DONE (PASS' $(abspath $(BUILD))/formal/stats_$*.log \
	  || { echo "formal stats $*: no pass in the log"; exit 1; }
