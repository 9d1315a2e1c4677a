# meter order: bounded proofs with one and two lanes, their cover traces and the codec
# lemma in make formal, and the deeper two-lane proof and the proofs under applied
# profiles in make formal-long
METER_FORMAL_TASKS := lanes1 lanes2 cover1 cover2 cover_apply1 codec68 codec69
METER_FORMAL_LONG_TASKS := deep2 apply1 apply2
METER_FORMAL_TIMEOUT ?= 900
METER_FORMAL_LONG_TIMEOUT ?= 7200

.PHONY: formal-meter formal-meter-long
formal-meter: $(addprefix formal-meter-,$(METER_FORMAL_TASKS))
formal-meter-long: $(addprefix formal-meter-,$(METER_FORMAL_LONG_TASKS))

FORMAL_RUNS += formal-meter formal-meter-long
FORMAL_LONG += formal-meter-long

meter_formal_timeout = $(if $(filter $(1),$(METER_FORMAL_LONG_TASKS)),$(METER_FORMAL_LONG_TIMEOUT),$(METER_FORMAL_TIMEOUT))

$(addprefix formal-meter-,$(METER_FORMAL_TASKS) $(METER_FORMAL_LONG_TASKS)): formal-meter-%:
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	@rm -rf $(BUILD)/formal/meter_$* && mkdir -p $(BUILD)/formal
	@echo "formal meter $*"
	@cd formal/meter && $(call run_time,$(abspath $(BUILD))/formal/meter_$*.time) \
	  timeout $(call scale_timeout,$(call meter_formal_timeout,$*)) sby -f \
	  -d $(abspath $(BUILD))/formal/meter_$* meter.sby $* > $(abspath $(BUILD))/formal/meter_$*.log 2>&1 \
	  || { tail -20 $(abspath $(BUILD))/formal/meter_$*.log; echo "FAILED formal meter $*"; exit 1; }
	@grep -q 'DONE (PASS' $(abspath $(BUILD))/formal/meter_$*.log \
	  || { echo "formal meter $*: no pass in the log"; exit 1; }
	@grep -h 'summary: Elapsed clock' $(abspath $(BUILD))/formal/meter_$*.log | sed -e 's/^SBY [0-9:]* //'
	@echo "PASSED formal meter $*"

# the order assertions in the simulator, driven by random traffic with the real codec
METER_ORDER_FILES := rtl/sk_pkg.sv rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv \
	rtl/sk_ram_macro_1r1w.sv rtl/sk_ram_mux.sv rtl/sk_ram_1r1w.sv rtl/sk_macros.f rtl/sk_meter_profiles.sv \
	rtl/sk_meter_mem.sv rtl/sk_meter_loop.sv rtl/sk_meter_issue.sv rtl/sk_meter.sv \
	formal/meter/sk_meter_order.sv formal/meter/sk_meter_fv.sv

$(eval $(call cocotb_test,meter_order_random))
meter_order_random_TOP := sk_meter_fv
meter_order_random_MODULE := test_meter_order
meter_order_random_FILES := $(METER_ORDER_FILES)
meter_order_random_PARAMS := RULES=8 PROFILES_USED=15
meter_order_random_PYPATH := formal formal/meter

$(eval $(call cocotb_test,meter_order_random_lanes2))
meter_order_random_lanes2_TOP := sk_meter_fv
meter_order_random_lanes2_MODULE := test_meter_order
meter_order_random_lanes2_FILES := $(METER_ORDER_FILES)
meter_order_random_lanes2_PARAMS := RULES=8 LANES=2 PROFILES_USED=15
meter_order_random_lanes2_PYPATH := formal formal/meter
