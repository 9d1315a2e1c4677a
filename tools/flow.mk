# elaboration check and synthesis with gatesyn

MACRO_MODELS = $(addprefix rtl/,$(shell sed -e 's://.*::' $(MACRO_LIST)))
MACRO_NAMES = $(filter-out sk_%,$(basename $(notdir $(MACRO_MODELS))))

elab: $(addprefix elab-,$(CHECK_RUNS))

# macro models are trusted and kept as black boxes, as synthesis sees the macros
elab-%:
	@echo "elab $* ($(RUN_$*))"
	@gatesyn lint --top $(call run_top,$*) $(call run_params,$*) --rules chip --no-latches \
	  $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_NAMES)) \
	  -F $(RTL_LIST)

# synthesis at the slow corner, with the macro libraries last
SYNTH_RUN ?= default
SYNTH_SDC ?= syn/sk_acl_top.sdc
SYNTH_THREADS ?= 4
ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(foreach kind,AO INVBUF OA SIMPLE,$(wildcard $(ASAP7_LIB)/asap7sc7p5t_$(kind)_RVT_SS_nldm_*.lib.gz)) \
	$(wildcard $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
SYNTH_MACRO_LIBS = $(foreach name,$(MACRO_NAMES),$(ASAP7_LIB)/$(name).lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(RUN_$(SYNTH_RUN))" || { echo "synth: no run $(SYNTH_RUN) (needs rtl/$(TOP).sv and rtl/cfg/$(SYNTH_RUN).cfg)"; exit 1; }
	@test -f $(SYNTH_SDC) || { echo "synth: constraints $(SYNTH_SDC) do not exist yet"; exit 1; }
	@test -n "$(strip $(SYNTH_CELL_LIBS))" || { echo "synth: no ASAP7 cell libraries under $(ASAP7_LIB)"; exit 1; }
	@rm -rf $(BUILD)/synth/$(SYNTH_RUN) && mkdir -p $(BUILD)/synth/$(SYNTH_RUN)
	@echo "synth $(SYNTH_RUN) ($(RUN_$(SYNTH_RUN))) into $(BUILD)/synth/$(SYNTH_RUN)"
	@SYNTH_OUT=$(BUILD)/synth/$(SYNTH_RUN) SYNTH_TOP=$(call run_top,$(SYNTH_RUN)) \
	  SYNTH_PARAMS="$(wordlist 2,$(words $(RUN_$(SYNTH_RUN))),$(RUN_$(SYNTH_RUN)))" \
	  SYNTH_FILES="$(addprefix rtl/,$(shell sed -e 's://.*::' $(RTL_LIST)))" \
	  SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_SDC=$(SYNTH_SDC) SYNTH_THREADS=$(SYNTH_THREADS) \
	  gatesyn tools/synth.tcl > $(BUILD)/synth/$(SYNTH_RUN)/synth.log 2>&1 \
	  || { tail -20 $(BUILD)/synth/$(SYNTH_RUN)/synth.log; exit 1; }
	@cat $(BUILD)/synth/$(SYNTH_RUN)/summary.rpt
	@grep -h '^Note: \[FLOW-04[02]\]' $(BUILD)/synth/$(SYNTH_RUN)/synth.log | sed -e 's/^Note: /layout estimate: /'
	@awk '/^worst slack/ { found = 1; late = ($$3 < 0) } END { exit (!found || late) }' \
	  $(BUILD)/synth/$(SYNTH_RUN)/summary.rpt || { echo "synth: setup timing is not met"; exit 1; }
