TESTS += test-bil

BIL_CASES := rx_errors wrap coarse_ends lock saturation holdover conflict sending role_change edges \
	lock_reset_gains saturation_reset_gains holdover_reset_gains swing holdover_integral holdover_saturated \
	judged_slot
BIL_RTL := rtl/lib/wci_clock_gate.sv rtl/bil/wci_bil.sv dv/unit/bil/wci_bil_logger.sv dv/formal/wci_bil_sva.sv

.PHONY: test-bil
test-bil:
	$(call unit_scenarios,bil,$(BIL_RTL),$(BIL_CASES))
