# line and branch coverage of rtl/*.sv over the registered simulator tests that
# dv/coverage_skip.txt leaves in, run on Verilator into build/coverage and merged there

COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_JOBS ?= 4
COVERAGE_TARGET ?= 90
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt
COVERAGE_SKIP_FILE ?= dv/coverage_skip.txt
COVERAGE_SKIP := $(shell sed -e 's/\#.*//' $(COVERAGE_SKIP_FILE))
COVERAGE_TESTS = $(filter-out $(COVERAGE_SKIP),$(foreach t,$(TESTS),$(if $($(t)_TOP),$(t))))
COVERAGE_RUNS = $(COVERAGE_DIR)/runs
COVERAGE_TIMEOUT ?= 3600

# Each configuration is built once and its tests share the model. The code that
# runs every cycle is compiled at -O1 and the initialization code without
# optimization, because the top-level tests ran 12 times slower at -O0 while -O1
# cost about a quarter more to compile. ccache, where it is installed, compiles
# the simulator's runtime once rather than for every model.
COVERAGE_CACHE = $(shell command -v ccache)
COVERAGE_MAKEFLAGS ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(if $(COVERAGE_CACHE),OBJCACHE=$(COVERAGE_CACHE))
COVERAGE_MAKE = $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j $(COVERAGE_JOBS) \
	BUILD=$(COVERAGE_RUNS) VENV=$(VENV) SIM=verilator SIM_COVERAGE=1 \
	TEST_TIMEOUT=$(COVERAGE_TIMEOUT) VERILATOR_MAKEFLAGS='$(COVERAGE_MAKEFLAGS)' \
	$(foreach t,$(COVERAGE_TESTS),$(if $($(t)_COVERAGE_PARAMS),$(t)_PARAMS='$($(t)_COVERAGE_PARAMS)'))

# A test with NAME_COVERAGE_PARAMS runs with those parameters in the coverage run
# only, on the model of other tests, so that five top-level models are built: two
# pipelines, four pipelines of 4-slot leaves, two pipelines with two lanes, and the
# meter tests' one pipeline with one lane and with two. The two-lane tests stay on
# two pipelines, because top_lanes_commit_point keeps its route tables in the
# second pipeline and runs there at its own parameters.
# Every test below passed there. By the per-test coverage data of 2026-12-21 the
# tests left in reach every point that the one-lane tests below reached on their
# own models. The two-lane tests below were measured on the shared model only.
COVERAGE_ON_TWO_TREES := top_gate_lookup top_image_commit_race top_repair_race top_reset \
	top_reset_one_cycle top_route_commit_order top_spill_tie
$(foreach t,$(COVERAGE_ON_TWO_TREES),$(eval $(t)_COVERAGE_PARAMS = $$(TOP_TWO_TREES)))
top_deep_errors_COVERAGE_PARAMS = $(DEEP_LEAF4)
COVERAGE_ON_LANES_TWO_TREES := top_lanes_patterns top_lanes_ecc top_lanes_image_rate \
	top_lanes_stats_after_reset top_lanes_reset_burst top_lanes_reset_one_cycle sweep_lanes_t1_l8_r2k_s16_p4 \
	sweep_lanes_t2_l4_r1k_s32_p16 sweep_lanes_t4_l8_r2k_s16_p4 sweep_lanes_stats_t2_l8_r1k_s64_p64
$(foreach t,$(COVERAGE_ON_LANES_TWO_TREES),$(eval $(t)_COVERAGE_PARAMS = $$(LANES_TWO_TREES)))

# Tests that the coverage run makes at their own parameters. Beside a make test of
# the same tree, as in CI, make test leaves them to the coverage run and counts
# their results from it, so they are not run twice. Known failures are not among
# them, because the list is kept for the simulator.
COVERAGE_KNOWN = $(shell sed -e 's/\#.*//' $(KNOWN_FAILURES))
COVERAGE_SHARED = $(filter-out $(COVERAGE_KNOWN),$(foreach t,$(COVERAGE_TESTS),$(if $($(t)_COVERAGE_PARAMS),,$(t))))

# Every test names its model as a prerequisite, so a model is built when the first
# test that needs it is due, and tests start while other models still build. The
# tests on the three top-level models go first, then the longest runs of make test,
# then the top-level tests, which are registered last.
COVERAGE_FIRST := top_lanes_commit_point top_deep_walk_leaf4 top_deep_errors top_route_commit_refusals
coverage_reverse = $(if $(1),$(call coverage_reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))
coverage_unique = $(if $(1),$(firstword $(1)) $(call coverage_unique,$(filter-out $(firstword $(1)),$(1))))
coverage_config = $(subst $(SPACE),:,$(strip $($(1)_TOP) $($(1)_FILES) $(or $($(1)_COVERAGE_PARAMS),$($(1)_PARAMS))))
COVERAGE_MODELS = $(strip $(call coverage_unique,$(foreach t,$(COVERAGE_TESTS),$(call coverage_config,$(t)))))
COVERAGE_ORDER = $(call coverage_unique,$(foreach t,$(COVERAGE_FIRST) $(TEST_FIRST),$(filter $(t),$(COVERAGE_TESTS))) \
	$(call coverage_reverse,$(COVERAGE_TESTS)))

.PHONY: coverage coverage-report

coverage: $(VENV_STAMP)
	@command -v verilator > /dev/null || { echo "coverage: verilator is not on PATH"; exit 1; }
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage is not on PATH"; exit 1; }
	@test -n "$(COVERAGE_TESTS)" || { echo "coverage: no simulator test is registered"; exit 1; }
	@test -z "$(filter-out $(TESTS),$(COVERAGE_SKIP))" || \
	  { echo "coverage: $(COVERAGE_SKIP_FILE) names tests that are not registered: $(filter-out $(TESTS),$(COVERAGE_SKIP))"; exit 1; }
	@echo "coverage: $(words $(COVERAGE_SKIP)) tests left out, with their reasons in $(COVERAGE_SKIP_FILE)"
	@rm -rf $(COVERAGE_RUNS) $(COVERAGE_DIR)/ccache && mkdir -p $(COVERAGE_RUNS)
	@echo "coverage: $(words $(COVERAGE_TESTS)) tests on $(words $(COVERAGE_MODELS)) Verilator models, $(COVERAGE_JOBS) jobs"
	@start=$$(date +%s); \
	CCACHE_DIR=$(abspath $(COVERAGE_DIR))/ccache $(COVERAGE_MAKE) \
	  $(addprefix test-,$(COVERAGE_ORDER)) > $(COVERAGE_DIR)/runs.log 2>&1; \
	touch $(COVERAGE_RUNS)/done; \
	echo "coverage: models and runs took $$(( $$(date +%s) - start )) s"
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory coverage-report

# The figures come from passing runs only, and a registered test that fails and
# is not a known failure fails the target as well. A known failure that passes on
# Verilator counts as a passing run, because the list is kept for the simulator.
coverage-report: $(VENV_STAMP)
	@awk '/^[[:space:]]*(#|$$)/ { next } { status = "$(COVERAGE_RUNS)/" $$1 "/status"; \
	    line = ""; getline line < status; close(status); if (line !~ /^passed/) print }' \
	  $(KNOWN_FAILURES) > $(COVERAGE_DIR)/known_failures.txt
	@$(PYTHON) dv/scripts/test_summary.py --build $(COVERAGE_RUNS) \
	  --known $(COVERAGE_DIR)/known_failures.txt \
	  --registered "$(TESTS)" $(COVERAGE_TESTS) > $(COVERAGE_DIR)/tests.txt; \
	  tests=$$?; grep -v '^PASSED' $(COVERAGE_DIR)/tests.txt; \
	  passed=$$(for t in $(COVERAGE_TESTS); do \
	    if grep -qs '^passed' $(COVERAGE_RUNS)/$$t/status; then echo $(COVERAGE_RUNS)/$$t; fi; done); \
	  data=; missing=; for d in $$passed; do \
	    if [ -f $$d/coverage.dat ]; then data="$$data $$d/coverage.dat"; else missing="$$missing $$d"; fi; done; \
	  test -z "$$missing" || { echo "coverage: no coverage data in$$missing"; exit 1; }; \
	  test -n "$$data" || { echo "coverage: no passing run"; exit 1; }; \
	  verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data > $(COVERAGE_DIR)/merge.log 2>&1 \
	    || { cat $(COVERAGE_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }; \
	  $(PYTHON) dv/scripts/coverage_report.py --data $(COVERAGE_DIR)/merged.dat \
	    --exclusions $(COVERAGE_EXCLUSIONS) --target $(COVERAGE_TARGET) \
	    --uncovered $(COVERAGE_DIR)/uncovered.txt --runs $$passed; \
	  report=$$?; \
	  if [ $$tests -ne 0 ] || [ $$report -ne 0 ]; then echo "FAILED coverage"; exit 1; fi; \
	  echo "PASSED coverage"
