# Reference model self-checks, independent of the RTL

TESTS += model

MODEL_BUILD := $(BUILD)/model

.PHONY: test-model
test-model:
	@mkdir -p $(MODEL_BUILD)
	@echo "model: numerics, error rules, generator and onnxruntime cross-check"
	@$(PYTHON) dv/model/fsh_model_test.py --out $(MODEL_BUILD) || { echo "FAIL model"; exit 1; }
