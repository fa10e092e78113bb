MODEL_BUILD := $(BUILD)/model
MODEL_ENV := PYTHONPATH=$(IW_ROOT)/dv/model IW_MODEL_BUILD=$(MODEL_BUILD)

UNIT_TESTS += test-model test-noise-budget

.PHONY: test-model test-noise-budget

test-model: $(VENV)/.done
	mkdir -p $(MODEL_BUILD)
	$(MODEL_ENV) $(PY) -m iwmodel.selftest

test-noise-budget: $(VENV)/.done
	$(MODEL_ENV) $(PY) -m iwmodel.budget
