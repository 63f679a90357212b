TESTS += test-stim

STIM_CASES := inphase hop32 hopchange violation limit_commit catchup carried ties boundary \
	review stall clear_ramp coarse4 coarse32 coarse_hop coarse_drop fine
STIM_RTL := rtl/lib/wci_clock_gate.sv rtl/lib/wci_mul.sv rtl/stim/wci_stim_divider.sv \
	rtl/stim/wci_stim_fifo.sv rtl/stim/wci_stim_sched.sv rtl/stim/wci_stim_checker.sv rtl/stim/wci_stim.sv

.PHONY: test-stim
test-stim:
	$(call unit_scenarios,stim,$(STIM_RTL),$(STIM_CASES))
