TESTS += test-bil-model

# the reference model of wci_bil against an independent simulation of two processors, no RTL
.PHONY: test-bil-model
test-bil-model:
	python3 -B dv/model/test_bil_model.py --out $(BUILD_DIR)/bil-model
