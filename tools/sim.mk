# cocotb runs on the simulator (Poppy) by default, or on Verilator with SIM=verilator

SIM ?= poppy
SIM_THREADS ?= 2
SEED ?= 1
TEST_TIMEOUT ?= 900
# a test may set NAME_TIMEOUT, the wall-clock limit of its run in seconds
test_timeout = $(call scale_timeout,$(or $($(1)_TIMEOUT),$(TEST_TIMEOUT)))
SIM_COVERAGE ?= 0
# each run and model build writes its wall-clock and processor seconds to a
# .time file beside its log, which dv/scripts/cpu_report.py sums up
run_time = /usr/bin/time -f '%e %U %S' -o $(1)

COCOTB_CONFIG = $(PYTHON) -m cocotb_tools.config
EMPTY :=
SPACE := $(EMPTY) $(EMPTY)

# sources: a .f list is read relative to itself, other files as given
sim_sources = $(foreach f,$(1),$(if $(filter %.f,$(f)),-F $(abspath $(f)),$(abspath $(f))))
sim_params = $(addprefix -G,$($(1)_PARAMS))
sim_pypath = $(subst $(SPACE),:,$(strip $(abspath $($(1)_PYPATH) dv)))

cocotb_env = COCOTB_TEST_MODULES=$($(1)_MODULE) \
	COCOTB_TOPLEVEL=$($(1)_TOP) \
	COCOTB_RANDOM_SEED=$(or $($(1)_SEED),$(SEED)) \
	COCOTB_RESULTS_FILE=results.xml \
	PYTHONPATH=$(call sim_pypath,$(1)) \
	PYGPI_PYTHON_BIN="$$($(COCOTB_CONFIG) --python-bin)" \
	GPI_USERS="$$($(COCOTB_CONFIG) --libpython);$$($(COCOTB_CONFIG) --pygpi-entry-point)"

# poppy exits 0 after a failed cocotb test, so results.xml decides; --error-exit
# makes a failed assertion or $error show in the exit code, and the first one
# ends the run, so that a failing run, such as a mutant's, stops early
POPPY_FLAGS ?= --error-exit 1 --stop-after-errors 1 --threads 1 --build-threads $(SIM_THREADS)

# build.rc tells a design that does not build from a test that fails: poppy
# writes "refused" as its status when it does not start the run
define cocotb_run_poppy
cd $(BUILD)/$(1) && $(cocotb_env) $(call run_time,sim.time) timeout $(call test_timeout,$(1)) \
	  poppy sim $(POPPY_FLAGS) --status sim.status --timescale 1ns/1ps \
	  -vpi "$$($(COCOTB_CONFIG) --lib-name-path vpi icarus)" \
	  $(call sim_sources,$($(1)_FILES)) --top $($(1)_TOP) $(call sim_params,$(1)) \
	  $($(1)_SIM_FLAGS) > sim.log 2>&1; echo $$? > sim.rc; \
	  if [ -s sim.status ] && ! grep -q '^refused' sim.status; then echo 0; else echo 1; fi > build.rc
endef

# the scheduling functions are split, because the C++ compiler spends minutes on
# each of the large ones
VERILATOR_FLAGS ?= -Wno-fatal --assert --output-split-cfuncs 1000
VERILATOR_COVERAGE_FLAGS = $(if $(filter 1,$(SIM_COVERAGE)),--coverage-line --coverage-user)

# Tests with the same top, sources and parameters share one Verilator model, built
# by sim-model-FIRST in $(BUILD)/models/FIRST, where FIRST is the first registered
# test of that configuration. cocotb picks the test module at run time.
sim_config = $(subst $(SPACE),:,$(strip $($(1)_TOP) $($(1)_FILES) $($(1)_PARAMS)))
sim_model = $(firstword $(foreach t,$(TESTS),$(if $($(t)_TOP),$(if $(filter \
	$(call sim_config,$(1)),$(call sim_config,$(t))),$(t)))))
sim_model_dir = $(abspath $(BUILD))/models/$(call sim_model,$(1))

sim_prerequisite_poppy =
sim_prerequisite_verilator = sim-model-$(call sim_model,$(1))

# Only the top's own signals and those listed in VERILATOR_PUBLIC are visible to
# cocotb, because making every signal public multiplies the size of the model. The
# C++ is compiled by a recursive make, which takes its jobs from the job slots of
# a parallel make and SIM_THREADS jobs otherwise.
VERILATOR_PUBLIC ?= dv/verilator_public.vlt
VERILATOR_MAKEFLAGS ?=

sim-model-%: $(VENV_STAMP)
	@rm -rf $(BUILD)/models/$* && mkdir -p $(BUILD)/models/$*
	@echo "build $* on verilator"
	@printf '`verilator_config\npublic_flat_rw -module "%s" -var "*"\n' $($*_TOP) \
	  > $(BUILD)/models/$*/top.vlt
	@cd $(BUILD)/models/$* && { $(call run_time,verilate.time) timeout $(call scale_timeout,$(TEST_TIMEOUT)) verilator --cc --exe \
	  $(VERILATOR_FLAGS) $(VERILATOR_COVERAGE_FLAGS) \
	  --vpi top.vlt $(abspath $(VERILATOR_PUBLIC)) --prefix Vtop -o Vtop -Mdir obj --timescale 1ns/1ps \
	  --top-module $($*_TOP) $(call sim_params,$*) \
	  -LDFLAGS "-Wl,-rpath,$$($(COCOTB_CONFIG) --lib-dir) -L$$($(COCOTB_CONFIG) --lib-dir) -lcocotbvpi_verilator" \
	  $(call sim_sources,$($*_FILES)) "$$($(COCOTB_CONFIG) --share)/lib/verilator/verilator.cpp" \
	  > build.log 2>&1; echo $$? > build.rc; }
	@if [ "$$(cat $(BUILD)/models/$*/build.rc 2> /dev/null)" = 0 ]; then cd $(BUILD)/models/$* && { \
	  $(call run_time,compile.time) timeout $(call scale_timeout,$(TEST_TIMEOUT)) $(MAKE) --no-print-directory -C obj -f Vtop.mk \
	  $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(SIM_THREADS)) $(VERILATOR_MAKEFLAGS) \
	  >> build.log 2>&1; echo $$? > build.rc; }; fi

define cocotb_run_verilator
cd $(BUILD)/$(1) && cp $(call sim_model_dir,$(1))/build.rc build.rc; \
	  if [ "$$(cat build.rc)" = 0 ]; then $(cocotb_env) $(call run_time,sim.time) timeout $(call test_timeout,$(1)) \
	  $(call sim_model_dir,$(1))/obj/Vtop > sim.log 2>&1; echo $$? > sim.rc; \
	  else echo "model $(call sim_model,$(1)) did not build" > sim.log; echo 1 > sim.rc; fi
endef

# the model a test needs is named once every test is registered
.SECONDEXPANSION:

# $(eval $(call cocotb_test,NAME)) registers NAME; its NAME_TOP, NAME_MODULE,
# NAME_FILES, NAME_PARAMS, NAME_PYPATH (and NAME_SEED) may follow in any order
define cocotb_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $$(VENV_STAMP) $$$$(call sim_prerequisite_$$$$(SIM),$(1))
	@rm -rf $$(BUILD)/$(1) && mkdir -p $$(BUILD)/$(1)
	@echo "run $(1) on $$(SIM)"
	@$$(call cocotb_run_$$(SIM),$(1))
	@$$(PYTHON) dv/scripts/check_results.py --name $(1) --dir $$(BUILD)/$(1)
endef

# random start state of one module, as a per-test simulator flag
SIM_RANDOM_INIT = --two-state=random:$(SEED) --two-state-module $(1)
