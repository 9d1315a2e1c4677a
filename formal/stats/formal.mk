# statistics forwarding: bounded proofs at narrow and full counter widths with one
# lane and at narrow widths with two, and the cover traces that show the checks
# are reached
STATS_FORMAL_TASKS := narrow full cover lanes2 lanes2_cover
FORMAL_TIMEOUT ?= 600

.PHONY: formal-stats
formal-stats: $(addprefix formal-stats-,$(STATS_FORMAL_TASKS))

FORMAL_RUNS += formal-stats

$(addprefix formal-stats-,$(STATS_FORMAL_TASKS)): formal-stats-%:
	@rm -rf $(BUILD)/formal/stats_$* && mkdir -p $(BUILD)/formal
	@echo "formal stats $*"
	@cd formal/stats && $(call run_time,$(abspath $(BUILD))/formal/stats_$*.time) \
	  timeout $(call scale_timeout,$(FORMAL_TIMEOUT)) sby -f -d $(abspath $(BUILD))/formal/stats_$* \
	  stats.sby $* > $(abspath $(BUILD))/formal/stats_$*.log 2>&1 \
	  || { tail -20 $(abspath $(BUILD))/formal/stats_$*.log; exit 1; }
	@grep -q 'DONE (PASS' $(abspath $(BUILD))/formal/stats_$*.log \
	  || { echo "formal stats $*: no pass in the log"; exit 1; }

# the forwarding checks as concurrent assertions, driven by random traffic in the simulator
$(eval $(call cocotb_test,stats_forwarding_random))
stats_forwarding_random_TOP := sk_stats_fv
stats_forwarding_random_MODULE := test_stats_forwarding
stats_forwarding_random_FILES := rtl/sk_pkg.sv rtl/sk_ram_macro_1r1w.sv rtl/sk_ram_mux.sv rtl/sk_ram_1r1w.sv \
	rtl/sk_macros.f rtl/sk_stats.sv formal/stats/sk_stats_fv.sv
stats_forwarding_random_PARAMS := RULES=8 PACKET_W=5 BYTE_W=20
stats_forwarding_random_PYPATH := formal formal/stats dv/unit/stats

$(eval $(call cocotb_test,stats_forwarding_random_lanes2))
stats_forwarding_random_lanes2_TOP := sk_stats_fv
stats_forwarding_random_lanes2_MODULE := test_stats_forwarding
stats_forwarding_random_lanes2_FILES := $(stats_forwarding_random_FILES)
stats_forwarding_random_lanes2_PARAMS := RULES=8 LANES=2 PACKET_W=5 BYTE_W=20
stats_forwarding_random_lanes2_PYPATH := $(stats_forwarding_random_PYPATH)
