TESTS += test-link

LINK_CASES := frames telemetry answer_edge meet
LINK_RTL := rtl/lib/wci_clock_gate.sv rtl/link/wci_link_telemetry.sv rtl/link/wci_link.sv \
	dv/formal/wci_link_sva.sv

.PHONY: test-link
test-link:
	$(call unit_scenarios,link,$(LINK_RTL),$(LINK_CASES))
