BUILD := build
VENV := $(BUILD)/venv
PYTHON := $(abspath $(VENV))/bin/python
VENV_STAMP := $(VENV)/.installed
HOST_PYTHON ?= python3

# Every wall-clock limit is multiplied by TIMEOUT_SCALE, which CI raises on a
# machine of fewer than eight cores, where its steps share fewer processors.
TIMEOUT_SCALE ?= 1
scale_timeout = $(shell expr $(1) \* $(TIMEOUT_SCALE))

RTL_LIST := rtl/sk_acl.f
MACRO_LIST := rtl/sk_macros.f
CONFIGS := $(wildcard rtl/cfg/*.cfg)
TOP := sk_acl_top

.PHONY: all lint test test-long elab model synth pnr gate mutants mutants-draw clean venv
all: lint test elab

# python environment for the testbench
venv: $(VENV_STAMP)

$(VENV_STAMP): dv/requirements.txt
	$(HOST_PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

# lint and elaboration runs: a top followed by its parameter overrides, one
# run for each configuration of the top, and unit runs for the shared modules
cfg_params = $(shell sed -e 's/#.*//' $(1))

ifneq ($(wildcard rtl/$(TOP).sv),)
CHECK_RUNS += $(foreach c,$(CONFIGS),$(basename $(notdir $(c))))
$(foreach c,$(CONFIGS),$(eval RUN_$(basename $(notdir $(c))) := $(TOP) $(call cfg_params,$(c))))
endif

CHECK_RUNS += fifo
RUN_fifo := sk_fifo WIDTH=64 DEPTH=40

CHECK_RUNS += ram_1rw_flops ram_1r1w_flops ram_1r1w_stats
RUN_ram_1rw_flops := sk_ram_1rw DEPTH=64 WIDTH=53
RUN_ram_1r1w_flops := sk_ram_1r1w DEPTH=32 WIDTH=74
RUN_ram_1r1w_stats := sk_ram_1r1w DEPTH=32768 WIDTH=74

CHECK_RUNS += meter meter_lanes2
RUN_meter := sk_meter RULES=32768 LANES=1
RUN_meter_lanes2 := sk_meter RULES=32768 LANES=2

CHECK_RUNS += ecc_cut0 ecc_cut1 ecc_split ecc_leaf ecc_action ecc_small
RUN_ecc_cut0 := sk_ecc_mem DEPTH=8192 DATA_W=46
RUN_ecc_cut1 := sk_ecc_mem DEPTH=16384 DATA_W=46
RUN_ecc_split := sk_ecc_mem DEPTH=1024 DATA_W=483
RUN_ecc_leaf := sk_ecc_mem DEPTH=2048 DATA_W=500
RUN_ecc_action := sk_ecc_mem DEPTH=16384 DATA_W=29 WORDS=4
RUN_ecc_small := sk_ecc_mem DEPTH=128 DATA_W=483

run_top = $(word 1,$(RUN_$(1)))
run_params = $(addprefix -G,$(wordlist 2,$(words $(RUN_$(1))),$(RUN_$(1))))

# lint
LINT_WAIVERS := rtl/lint/verilator.vlt

# Verilator's optimizations of the model are switched off, because lint writes no
# model. Without the DFG pass a combinational loop that it would have broken up is
# still reported (UNOPTFLAT).
LINT_NO_OPT := -fno-dfg -fno-localize -fno-func-opt -fno-subst -fno-subst-const -fno-reorder \
	-fno-combine -fno-life -fno-life-post

lint: $(addprefix lint-,$(CHECK_RUNS))

lint-%:
	@echo "lint $* ($(RUN_$*))"
	@verilator --lint-only --quiet -Wall $(LINT_NO_OPT) $(LINT_WAIVERS) -F $(RTL_LIST) -F $(MACRO_LIST) \
	  --top-module $(call run_top,$*) $(call run_params,$*)
	@slang --quiet -Werror --top $(call run_top,$*) $(call run_params,$*) \
	  -F $(RTL_LIST) -F $(MACRO_LIST)

# tests
TESTS :=
include tools/sim.mk
include tools/flow.mk
include $(sort $(wildcard dv/unit/*/test.mk))
include dv/model/test.mk
include $(sort $(wildcard dv/tests*.mk))
include formal/formal.mk
include dv/coverage.mk
include syn/runs.mk
include tools/pnr.mk

# make test measures the throughput target at the smallest capacity that holds a
# live tree and the 4,096-rule rewrite, one pipeline of 8,192 rules, with one lane
# (top_rewrite_full_rate) and with two (top_lanes_rewrite_full_rate). The runs at
# full size and the default configuration take 3 to 15 minutes each on an idle
# machine and twice that beside CI's other steps, too long for its half hour, so
# they are left to make test-long. In make test, top_route_capacity_small fills
# the smallest route capacity and top_deep_walk_leaf4 walks every level at 2,048
# rules.
TEST_LONG := top_lanes_full_rate top_route_capacity_default top_full_capacity top_rewrite_target \
	top_deep_walk
RUN_TESTS ?= $(filter-out $(TEST_LONG),$(TESTS))
KNOWN_FAILURES ?= dv/known_failures.txt

# The longest runs start first, in the order of their processor times on the
# simulator, so that none of them is left running alone at the end.
TEST_FIRST := top_lanes_full_rate top_route_capacity_default top_rewrite_target top_full_capacity \
	top_lanes_rewrite_full_rate top_rewrite_full_rate top_scrub_under_load top_update_traffic \
	top_image_rate top_network_reset stats_full top_route_lookup top_lanes_image_rate model-py \
	top_lanes_last_region_reset top_lanes_route top_deep_walk_leaf4 top_deep_walk top_multi_tree \
	top_lanes_patterns top_lanes_commit_then_write top_network_drain top_reset_scrub_stats
TEST_ORDER = $(foreach t,$(TEST_FIRST),$(filter $(t),$(RUN_TESTS))) $(filter-out $(TEST_FIRST),$(RUN_TESTS))

# With TEST_SHARED_RUNS naming the runs folder of a coverage run that began beside
# it when TEST_SHARED_SINCE was written, as in CI, make test leaves the tests that
# the coverage run makes at their own parameters (COVERAGE_SHARED) to it, and its
# summary waits for their results there.
TEST_SHARED = $(if $(TEST_SHARED_RUNS),$(filter $(COVERAGE_SHARED),$(RUN_TESTS)))
TEST_OWN = $(strip $(filter-out $(TEST_SHARED),$(TEST_ORDER)))

test: $(VENV_STAMP)
	@rm -f $(foreach t,$(RUN_TESTS),$(BUILD)/$(t)/status)
	@$(if $(TEST_OWN),$(MAKE) --no-print-directory -k $(addprefix test-,$(TEST_OWN)) || true)
	@$(PYTHON) dv/scripts/test_summary.py --build $(BUILD) --known $(KNOWN_FAILURES) \
	  --registered "$(TESTS)" $(if $(TEST_SHARED),--shared "$(TEST_SHARED)" \
	  --shared-build $(TEST_SHARED_RUNS) --since $(TEST_SHARED_SINCE) --wait $(call scale_timeout,$(COVERAGE_TIMEOUT))) \
	  $(RUN_TESTS)

test-long: $(VENV_STAMP)
	@$(MAKE) --no-print-directory test RUN_TESTS="$(TEST_LONG)"

# mutation testing: faults drawn into dv/mutants/mutants.csv, each run on a copy
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 600
MUTANT_DRAW ?= 30

# MUTANT_BASELINES names the build folder of a make test of the same tree that runs
# beside this one, begun when MUTANT_BASELINES_SINCE was written; its results then
# stand for the unchanged runs of the killing tests that it runs on the simulator
mutants: $(VENV_STAMP)
	@$(PYTHON) dv/mutants/run.py --venv $(VENV) --registered "$(TESTS)" \
	  --jobs $(MUTANT_JOBS) --timeout $(call scale_timeout,$(MUTANT_TIMEOUT)) --build $(BUILD)/mutants \
	  $(if $(MUTANT_BASELINES),--baselines $(MUTANT_BASELINES) \
	    --baseline-tests "$(filter-out $(TEST_SHARED),$(RUN_TESTS))") \
	  $(if $(MUTANT_BASELINES_SINCE),--since $(MUTANT_BASELINES_SINCE)) $(MUTANTS)

# tests built with two lanes, the only ones that reach a line elaborated at LANES = 2 alone
MUTANT_LANES_TESTS = $(foreach t,$(TESTS),$(if $(filter LANES=2,$($(t)_PARAMS)),$(t)))

mutants-draw:
	@$(HOST_PYTHON) dv/mutants/draw.py --registered "$(TESTS)" --count $(MUTANT_DRAW) \
	  --lanes-tests "$(MUTANT_LANES_TESTS)" $(if $(MUTANT_SPREAD),--spread) \
	  $(if $(MUTANT_SINCE),--since $(MUTANT_SINCE))

# protocol models
model:
	@test -f model/Makefile || { echo "model: model/Makefile does not exist yet"; exit 1; }
	$(MAKE) -C model

clean:
	find $(BUILD) -mindepth 1 -maxdepth 1 ! -name venv -exec rm -rf {} +
