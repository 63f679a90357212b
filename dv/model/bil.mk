# tests of the models alone, which leave no coverage of the RTL
MODEL_TESTS := test-bil-model test-bil-sweep
TESTS += $(MODEL_TESTS)

# the reference model of wci_bil against an independent simulation of two processors, no RTL
.PHONY: test-bil-model
test-bil-model:
	python3 -B dv/model/test_bil_model.py --out $(BUILD_DIR)/bil-model

# lock time and locked slot error of the loop settings, a few cases in CI and the whole sweep outside it
.PHONY: test-bil-sweep bil-sweep
test-bil-sweep:
	python3 -B dv/model/sweep_bil.py --short

bil-sweep:
	python3 -B dv/model/sweep_bil.py
