# line and branch coverage of rtl/*.sv over every registered simulator test,
# run on Verilator into build/coverage and merged there

COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_JOBS ?= 4
COVERAGE_TARGET ?= 90
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt
COVERAGE_TESTS = $(foreach t,$(TESTS),$(if $($(t)_TOP),$(t)))
COVERAGE_RUNS = $(COVERAGE_DIR)/runs
COVERAGE_CACHE = $(shell command -v ccache)

COVERAGE_TIMEOUT ?= 3600

# builds dominate the run, so the models are compiled at -O1 rather than -Os
COVERAGE_MAKE = $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j $(COVERAGE_JOBS) \
	BUILD=$(COVERAGE_RUNS) VENV=$(VENV) SIM=verilator SIM_COVERAGE=1 SIM_THREADS=$(SIM_THREADS) \
	TEST_TIMEOUT=$(COVERAGE_TIMEOUT) VERILATOR_FLAGS="$(VERILATOR_FLAGS) -MAKEFLAGS OPT_FAST=-O1"
COVERAGE_ENV = OBJCACHE=$(COVERAGE_CACHE) CCACHE_DIR=$(abspath $(COVERAGE_DIR))/ccache

# the first test of each build (top, files, parameters) runs before the others,
# so that they take its compiled objects from the compiler cache; the large
# top-level builds are registered last and start first
coverage_reverse = $(if $(1),$(call coverage_reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))
coverage_build = $(subst $(SPACE),:,$(strip $($(1)_TOP) $($(1)_FILES) $($(1)_PARAMS)))
coverage_first = $(eval COVERAGE_BUILDS :=)$(strip $(foreach t,$(COVERAGE_TESTS),$(if $(filter $(call coverage_build,$(t)),\
	$(COVERAGE_BUILDS)),,$(eval COVERAGE_BUILDS += $(call coverage_build,$(t)))$(t))))

.PHONY: coverage coverage-report

coverage: SIM_THREADS = 1
coverage: $(VENV_STAMP)
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage is not on PATH"; exit 1; }
	@test -n "$(COVERAGE_TESTS)" || { echo "coverage: no simulator test is registered"; exit 1; }
	@rm -rf $(COVERAGE_RUNS) && mkdir -p $(COVERAGE_RUNS)
	@echo "coverage: $(words $(COVERAGE_TESTS)) tests on Verilator, $(COVERAGE_JOBS) at a time"
	@start=$$(date +%s); \
	$(COVERAGE_ENV) $(COVERAGE_MAKE) $(addprefix test-,$(call coverage_reverse,$(coverage_first))) \
	  > $(COVERAGE_DIR)/first.log 2>&1; \
	$(COVERAGE_ENV) $(COVERAGE_MAKE) $(addprefix test-,$(filter-out $(coverage_first),$(COVERAGE_TESTS))) \
	  > $(COVERAGE_DIR)/rest.log 2>&1; \
	echo "coverage: runs took $$(( $$(date +%s) - start )) s"
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory coverage-report

# the figures come from passing runs only; a registered test that fails and is
# not a known failure fails the target as well
coverage-report: $(VENV_STAMP)
	@$(PYTHON) dv/scripts/test_summary.py --build $(COVERAGE_RUNS) --known $(KNOWN_FAILURES) \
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
