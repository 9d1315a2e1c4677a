# self-checks of the reference model, the image builder and the rule-set generators

MODEL_METER_TESTS := $(sort $(wildcard $(abspath dv/model/tests)/test_meter*.py))
MODEL_TESTS := $(filter-out $(MODEL_METER_TESTS),$(sort $(wildcard $(abspath dv/model/tests)/test_*.py)))

TESTS += model-py
.PHONY: test-model-py
test-model-py: $(VENV_STAMP)
	@rm -rf $(BUILD)/model-py && mkdir -p $(BUILD)/model-py
	@echo "run model-py with pytest"
	@cd $(BUILD)/model-py && PYTHONDONTWRITEBYTECODE=1 $(call run_time,sim.time) timeout $(call scale_timeout,$(TEST_TIMEOUT)) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=results.xml \
	  $(MODEL_TESTS) > sim.log 2>&1; echo $$? > sim.rc
	@$(PYTHON) dv/scripts/check_results.py --name model-py --dir $(BUILD)/model-py

# the meter model against hand-worked cases and a plain token bucket
TESTS += model-meter
.PHONY: test-model-meter
test-model-meter: $(VENV_STAMP)
	@rm -rf $(BUILD)/model-meter && mkdir -p $(BUILD)/model-meter
	@echo "run model-meter with pytest"
	@cd $(BUILD)/model-meter && PYTHONDONTWRITEBYTECODE=1 $(call run_time,sim.time) timeout $(call scale_timeout,$(TEST_TIMEOUT)) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=results.xml \
	  $(MODEL_METER_TESTS) > sim.log 2>&1; echo $$? > sim.rc
	@$(PYTHON) dv/scripts/check_results.py --name model-meter --dir $(BUILD)/model-meter
