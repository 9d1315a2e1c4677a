# layout runs: gatesyn synthesis of each unit, laypnr under the stock flow, the
# flow's reports, eqcheck of each routed netlist, and the gate-level tests of
# the synthesized block on Poppy; the runs are listed in syn/runs.mk

PNR_DIR = $(BUILD)/pnr
GATE_DIR = $(BUILD)/gate
GATE_NETLIST = $(GATE_DIR)/sk_acl_top.v
COMMA := ,
PNR_JOBS ?= 3
PNR_NUM_CORES ?= 1
PNR_SYNTH_THREADS ?= 1
GATE_SYNTH_THREADS ?= 3
PNR_EQ_WALL ?= 1800
LAYPNR = $(shell command -v laypnr)

# The tree is held to 80 ps of skew, because beside the leaf memories it
# reached 364 ps unbounded and then missed hold from the ports.
PNR_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 80
FLOW_LIBS_REAL = $(realpath $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))
RTL_FILES = $(addprefix rtl/,$(shell sed -e 's://.*::' $(RTL_LIST)))

.PHONY: pnr pnr-report gate pnr-check-tools
# the gate netlist is built first, so that its tests take job slots at once
# beside the layout runs
pnr: pnr-check-tools $(GATE_NETLIST)
	@rm -f $(PNR_DIR)/*/status $(foreach test,$(GATE_TESTS),$(BUILD)/$(test)/status)
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix test-,$(GATE_TESTS)) \
	  $(addprefix pnr-,$(PNR_RUNS)) || true
	@failed=0; \
	  $(HOST_PYTHON) syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_RUNS)) || failed=1; \
	  for run in $(PNR_RUNS); do \
	    echo "equivalence $$run: $$(cat $(PNR_DIR)/$$run/eq/summary 2>/dev/null || echo 'not run')"; \
	    grep -qx pass $(PNR_DIR)/$$run/status 2>/dev/null || failed=1; \
	  done; \
	  for test in $(GATE_TESTS); do \
	    echo "$$test: $$(cat $(BUILD)/$$test/status 2>/dev/null || echo 'not run')"; \
	    grep -q '^passed' $(BUILD)/$$test/status 2>/dev/null || failed=1; \
	  done; \
	  exit $$failed

pnr-check-tools:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@for tool in gatesyn laypnr eqcheck poppy; do \
	  command -v $$tool > /dev/null || { echo "pnr: $$tool is not on PATH"; exit 1; }; done

# synthesis, reference for equivalence, layout and equivalence of one run; the
# status file holds pass only when every step ended well
pnr-%: pnr-check-tools
	@test -n "$(PNR_TOP_$*)" || { echo "pnr: no run $*"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq/in
	@echo "pnr $*: synthesis of $(PNR_TOP_$*) $(PNR_PARAMS_$*)"
	@date +%s > $(PNR_DIR)/$*/started
	@SYNTH_OUT=$(PNR_DIR)/$*/synth SYNTH_TOP=$(PNR_TOP_$*) SYNTH_PARAMS="$(PNR_PARAMS_$*)" \
	  SYNTH_FILES="$(RTL_FILES)" SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_SDC=$(SYNTH_SDC) SYNTH_THREADS=$(PNR_SYNTH_THREADS) \
	  gatesyn tools/synth.tcl > $(PNR_DIR)/$*/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/synth/synth.log; echo "pnr $*: synthesis failed"; exit 1; }
	@gatesyn ref --top $(PNR_TOP_$*) $(addprefix -G ,$(PNR_PARAMS_$*)) \
	  $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) -o $(PNR_DIR)/$*/eq/in/ref.v \
	  --findings $(PNR_DIR)/$*/eq/ref.findings $(RTL_FILES) > $(PNR_DIR)/$*/eq/ref.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/eq/ref.log; echo "pnr $*: reference failed"; exit 1; }
	@echo "pnr $*: layout"
	@MAKEFLAGS= CTS_ARGS="$(PNR_CTS_ARGS)" \
	  $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_NUM_CORES) \
	  PNR_RUN=$* PNR_TOP=$(PNR_TOP_$*) PNR_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v) \
	  PNR_DIE=$(PNR_DIE_$*) PNR_UTILIZATION=$(PNR_UTILIZATION_$*) PNR_HALO="$(PNR_HALO_$*)" \
	  PNR_MACRO_PLACEMENT=$(PNR_MACRO_PLACEMENT_$*) PNR_PDN=$(PNR_PDN_$*) \
	  PNR_PLACE_DENSITY=$(PNR_PLACE_DENSITY_$*) PNR_CELL_PAD=$(PNR_CELL_PAD_$*) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/flow.log; echo "pnr $*: layout failed"; exit 1; }
	@date +%s > $(PNR_DIR)/$*/routed
	@echo "pnr $*: equivalence"
# an x or undriven net of the reference may take any value in the netlist
	@cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/st
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP_$*)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP_$*)'"; \
	  echo "liberty_files: [$(subst $(SPACE),$(COMMA)$(SPACE),$(foreach lib,$(FLOW_LIBS_REAL),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_DIR)/$*/eq/ref.findings && echo dont_care || echo free)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/st']"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  echo "report_json: report.json"; } > $(PNR_DIR)/$*/eq/job.yaml
	@cd $(PNR_DIR)/$*/eq && start=$$(date +%s) && { eqcheck --config job.yaml > eqcheck.log 2>&1; \
	  echo $$? > rc; }; echo "exit $$(cat rc), $$(( $$(date +%s) - start )) s, $$(grep '^golden_x' job.yaml)" > summary
	@echo "pnr $*: equivalence exit $$(cat $(PNR_DIR)/$*/eq/rc) (0 equal, 1 not equal, 2 no answer)"
	@test "$$(cat $(PNR_DIR)/$*/eq/rc)" = 0 || { tail -5 $(PNR_DIR)/$*/eq/eqcheck.log; exit 1; }
	@echo pass > $(PNR_DIR)/$*/status

pnr-report:
	@$(HOST_PYTHON) syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_RUNS))

# gate-level: the block synthesized at the harness's configuration, with the
# kit's cell models and the macro models, without timing
GATE_PARAMS = $(TOP_SMALL)
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TESTS := gate_lookup gate_reset_known
GATE_TIMEOUT ?= 3600

# The netlist takes no parameters, so its header gets those of the RTL top,
# with the synthesized values where the configuration sets them. The test's
# identity check reads them back from CONFIG.
GATE_HEADER_VALUES = $(foreach param,$(GATE_PARAMS),-e 's/^parameter int $(firstword $(subst =, ,$(param))) = .*/parameter int $(param)/')

# The parameters are kept in a file that changes only when they do, so that
# the netlist is synthesized again at a new configuration.
GATE_PARAMS_FILE = $(BUILD)/gate.params

$(GATE_PARAMS_FILE): FORCE
	@mkdir -p $(@D)
	@echo '$(GATE_PARAMS)' | cmp -s - $@ || echo '$(GATE_PARAMS)' > $@

.PHONY: FORCE
FORCE:

$(GATE_NETLIST): $(RTL_FILES) $(RTL_LIST) $(SYNTH_SDC) $(GATE_PARAMS_FILE) tools/synth.tcl \
	tools/synth_read.tcl tools/synth_reports.tcl tools/pnr.mk
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)/synth
	@echo "gate: synthesis of sk_acl_top $(GATE_PARAMS)"
	@SYNTH_OUT=$(GATE_DIR)/synth SYNTH_TOP=sk_acl_top SYNTH_PARAMS="$(GATE_PARAMS)" \
	  SYNTH_FILES="$(RTL_FILES)" SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_SDC=$(SYNTH_SDC) SYNTH_THREADS=$(GATE_SYNTH_THREADS) \
	  gatesyn tools/synth.tcl > $(GATE_DIR)/synth/synth.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/synth/synth.log; echo "gate: synthesis failed"; exit 1; }
	@grep -q '^module sk_acl_top(' $(GATE_DIR)/synth/sk_acl_top.v || { echo "gate: no top module header"; exit 1; }
	@params=$$(sed -n -e '/^#($$/,/^) ($$/s/^ *\(parameter .*[^,]\),*$$/\1/p' rtl/sk_acl_top.sv \
	  | sed $(GATE_HEADER_VALUES) | paste -sd, -); \
	  test -n "$$params" || { echo "gate: no parameters in the header of rtl/sk_acl_top.sv"; exit 1; }; \
	  sed -e "0,/^module sk_acl_top(/s//module sk_acl_top #($$params) (/" $(GATE_DIR)/synth/sk_acl_top.v > $@

define gate_test
.PHONY: test-$(1)
test-$(1): TEST_TIMEOUT = $(GATE_TIMEOUT)
test-$(1): $$(VENV_STAMP) $(GATE_NETLIST)
	@rm -rf $$(BUILD)/$(1) && mkdir -p $$(BUILD)/$(1)
	@echo "run $(1) on the netlist"
	@$$(call cocotb_run_poppy,$(1))
	@$$(PYTHON) dv/scripts/check_results.py --name $(1) --dir $$(BUILD)/$(1)
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(GATE_NETLIST) $(GATE_CELL_MODELS) $(MACRO_LIST) dv/tb/sk_tb_top.sv
$(1)_PYPATH := dv/model dv/tests
$(1)_PARAMS := $(GATE_PARAMS)
$(1)_SIM_FLAGS := -nospecify
endef

$(eval $(call gate_test,gate_lookup,test_gate_lookup))
$(eval $(call gate_test,gate_reset_known,test_reset_known))

gate: $(addprefix test-,$(GATE_TESTS))

# port budgets between layout runs: every run synthesized under the present
# budgets, then the boundary times of syn/port_budgets.py, written into the
# constraints
BUDGET_DIR = $(BUILD)/budgets
BUDGET_CONFIGS = $(foreach cfg,$(PNR_CFG) $(PNR_LANES_CFG),\
	--config $(cfg):$(subst $(SPACE),$(COMMA),$(wordlist 2,$(words $(RUN_$(cfg))),$(RUN_$(cfg)))))

.PHONY: budgets
budgets: $(addprefix budget-,$(PNR_RUNS))
	@$(HOST_PYTHON) syn/port_budgets.py --sdc $(SYNTH_SDC) --timing $(BUDGET_DIR) \
	  $(foreach run,$(PNR_RUNS),--run $(run):$(PNR_TOP_$(run))) $(BUDGET_CONFIGS) \
	  --rtl $(RTL_LIST) $(MACRO_LIST)

budget-%:
	@test -n "$(PNR_TOP_$*)" || { echo "budgets: no run $*"; exit 1; }
	@rm -rf $(BUDGET_DIR)/$* && mkdir -p $(BUDGET_DIR)/$*
	@SYNTH_OUT=$(BUDGET_DIR)/$* SYNTH_TOP=$(PNR_TOP_$*) SYNTH_PARAMS="$(PNR_PARAMS_$*)" \
	  SYNTH_FILES="$(RTL_FILES)" SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_SDC=$(SYNTH_SDC) SYNTH_THREADS=1 \
	  gatesyn tools/port_timing.tcl > $(BUDGET_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(BUDGET_DIR)/$*/synth.log; echo "budgets: synthesis of $* failed"; exit 1; }
	@test -s $(BUDGET_DIR)/$*/ports.tsv || { echo "budgets: $* wrote no port timing"; exit 1; }
