# formal proofs: a folder under formal/ with its own formal.mk adds its targets to
# FORMAL_RUNS, and every .sby of the other folders is run here from its own folder

# The reclaim proof takes about 450 s alone and ran past 900 s beside the
# coverage builds and layout runs of a loaded machine.
FORMAL_TIMEOUT ?= 1800
# A proof may set FORMAL_TIMEOUT_NAME. The two-lane reclaim proof took 1,291 s
# beside the one-lane proof and two simulations, and 2,337 s beside three.
FORMAL_TIMEOUT_reclaim_lanes2 ?= 3600
FORMAL_THREADS ?= 1
FORMAL_RUNS :=

# Proofs too long for CI's half hour run in make formal-long, outside CI like the
# protocol models, and make formal leaves them out.
FORMAL_LONG := formal-reclaim_lanes2

FORMAL_FRAGMENTS := $(wildcard formal/*/formal.mk)
include $(FORMAL_FRAGMENTS)

FORMAL_SBY := $(sort $(filter-out $(addsuffix %,$(dir $(FORMAL_FRAGMENTS))),$(wildcard formal/*/*.sby)))
FORMAL_JOBS := $(basename $(notdir $(FORMAL_SBY)))
FORMAL_RUNS += $(addprefix formal-,$(FORMAL_JOBS))

.PHONY: formal formal-long $(addprefix formal-,$(FORMAL_JOBS))

formal: $(filter-out $(FORMAL_LONG),$(FORMAL_RUNS))
	@test -n "$(strip $(filter-out $(FORMAL_LONG),$(FORMAL_RUNS)))" || { echo "formal: no proof under formal/"; exit 1; }
	@echo "PASSED formal: $(strip $(filter-out $(FORMAL_LONG),$(FORMAL_RUNS)))"

formal-long: $(FORMAL_LONG)
	@test -n "$(strip $(filter $(FORMAL_LONG),$(FORMAL_RUNS)))" || { echo "formal-long: no such proof"; exit 1; }
	@echo "PASSED formal-long: $(strip $(FORMAL_LONG))"

# sby answers 0 only when every task passed; a task left undecided, an error or
# the time limit all fail the target
define formal_job
formal-$(1):
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	@rm -rf $$(BUILD)/formal/$(1) && mkdir -p $$(BUILD)/formal/$(1)
	@echo "prove $(1)"
	@cd $(dir $(2)) && $$(call run_time,$$(abspath $$(BUILD)/formal/$(1))/sby.time) timeout $$(call scale_timeout,$$(or $$(FORMAL_TIMEOUT_$(1)),$$(FORMAL_TIMEOUT))) sby -f -j $$(FORMAL_THREADS) \
	  --prefix $$(abspath $$(BUILD)/formal/$(1))/$(1) $(notdir $(2)) \
	  > $$(abspath $$(BUILD)/formal/$(1))/sby.log 2>&1; \
	  rc=$$$$?; \
	  grep -h 'DONE\|summary: *\(successful\|failed\|Elapsed clock\)' \
	    $$(abspath $$(BUILD)/formal/$(1))/sby.log | sed -e 's/^SBY [0-9:]* //'; \
	  if [ $$$$rc -ne 0 ]; then echo "FAILED formal $(1) (sby exit $$$$rc)"; exit 1; fi; \
	  echo "PASSED formal $(1)"
endef

$(foreach sby,$(FORMAL_SBY),$(eval $(call formal_job,$(basename $(notdir $(sby))),$(sby))))

# the reclaim rules as concurrent assertions, driven by random traffic in the simulator
$(eval $(call cocotb_test,reclaim_random))
reclaim_random_TOP := sk_reclaim_fv
reclaim_random_MODULE := test_reclaim
reclaim_random_FILES := rtl/sk_pkg.sv rtl/sk_desc_bank.sv rtl/sk_root.sv rtl/sk_keyline.sv rtl/sk_region_table.sv \
	rtl/sk_commit.sv formal/reclaim/sk_reclaim_fv.sv
reclaim_random_PARAMS := PROFILES=2 REGIONS=3
reclaim_random_PYPATH := formal formal/reclaim

# the same with two lanes, a key of its own in each
$(eval $(call cocotb_test,reclaim_random_lanes2))
reclaim_random_lanes2_TOP := sk_reclaim_fv
reclaim_random_lanes2_MODULE := test_reclaim
reclaim_random_lanes2_FILES := $(reclaim_random_FILES)
reclaim_random_lanes2_PARAMS := PROFILES=2 REGIONS=3 LANES=2
reclaim_random_lanes2_PYPATH := formal formal/reclaim
