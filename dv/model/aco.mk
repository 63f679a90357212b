# the reference model of wci_aco against its double-precision analysis, no RTL
MODEL_TESTS += test-aco-model
TESTS += test-aco-model

.PHONY: test-aco-model
test-aco-model:
	python3 -B dv/model/test_aco_model.py --out $(BUILD_DIR)/aco-model
