TESTS += test-arb

ARB_RTL := rtl/pkg/wci_pkg.sv rtl/lib/wci_clock_gate.sv rtl/arb/wci_arb.sv dv/formal/wci_arb_sva.sv \
	dv/unit/arb/tb_arb.sv

# both builds, each against its own case file
.PHONY: test-arb test-arb-large test-arb-small
test-arb: test-arb-large test-arb-small

test-arb-large test-arb-small: test-arb-%:
	$(call unit_cases,arb,$(ARB_RTL))
