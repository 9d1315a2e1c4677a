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

# synthesis at the slow corner, with the macro libraries last, of every run of
# SYNTH_RUNS, each into $(BUILD)/synth/RUN
SYNTH_RUNS ?= default profiles64 lanes2
SYNTH_SDC ?= syn/sk_acl_top.sdc
SYNTH_THREADS ?= 4
ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(foreach kind,AO INVBUF OA SIMPLE,$(wildcard $(ASAP7_LIB)/asap7sc7p5t_$(kind)_RVT_SS_nldm_*.lib.gz)) \
	$(wildcard $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
SYNTH_MACRO_LIBS = $(foreach name,$(MACRO_NAMES),$(ASAP7_LIB)/$(name).lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_REPORTS = summary.rpt units.rpt unit_paths.rpt timing.rpt endpoints.rpt estimate.rpt \
	cells.rpt memories.rpt reset.rpt

# every run is synthesized, even after one has failed, and the runs are judged
# together from their reports
synth: $(addprefix synth-run-,$(SYNTH_RUNS))
	@status=0; for run in $(SYNTH_RUNS); do \
	  for report in $(SYNTH_REPORTS); do \
	    test -s $(BUILD)/synth/$$run/$$report || { echo "synth: $$run wrote no $$report"; status=1; }; \
	  done; \
	  awk '/^worst slack/ { found = 1; late = ($$3 < 0) } END { exit (!found || late) }' \
	    $(BUILD)/synth/$$run/summary.rpt 2>/dev/null \
	    || { echo "synth: $$run does not meet setup timing"; status=1; }; \
	  awk '/^reset slack/ { found = 1; late = ($$3 < 0) } END { exit (!found || late) }' \
	    $(BUILD)/synth/$$run/summary.rpt 2>/dev/null \
	    || { echo "synth: $$run has no reset slack or misses it"; status=1; }; \
	done; exit $$status

synth-run-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(RUN_$*)" || { echo "synth: no run $* (needs rtl/$(TOP).sv and rtl/cfg/$*.cfg)"; exit 1; }
	@test -f $(SYNTH_SDC) || { echo "synth: constraints $(SYNTH_SDC) do not exist yet"; exit 1; }
	@test -n "$(strip $(SYNTH_CELL_LIBS))" || { echo "synth: no ASAP7 cell libraries under $(ASAP7_LIB)"; exit 1; }
	@rm -rf $(BUILD)/synth/$* && mkdir -p $(BUILD)/synth/$*
	@echo "synth $* ($(RUN_$*)) into $(BUILD)/synth/$*"
	@SYNTH_OUT=$(BUILD)/synth/$* SYNTH_TOP=$(call run_top,$*) \
	  SYNTH_PARAMS="$(wordlist 2,$(words $(RUN_$*)),$(RUN_$*))" \
	  SYNTH_FILES="$(addprefix rtl/,$(shell sed -e 's://.*::' $(RTL_LIST)))" \
	  SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_SDC=$(SYNTH_SDC) SYNTH_THREADS=$(SYNTH_THREADS) \
	  gatesyn tools/synth.tcl > $(BUILD)/synth/$*/synth.log 2>&1 \
	  || { echo "synth: gatesyn failed on $*"; tail -20 $(BUILD)/synth/$*/synth.log; }
	@cat $(BUILD)/synth/$*/summary.rpt 2>/dev/null || true
	@grep -h '^Note: \[FLOW-04[02]\]' $(BUILD)/synth/$*/synth.log | sed -e 's/^Note: /layout estimate: /' || true
