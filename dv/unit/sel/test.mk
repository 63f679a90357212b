TESTS += test-sel

SEL_TEST_FILES := rtl/pkg/wci_pkg.sv rtl/lib/wci_clock_gate.sv rtl/lib/wci_mul.sv \
	rtl/sel/wci_sel_zc.sv rtl/sel/wci_sel.sv dv/unit/sel/tb_sel.sv

# both builds, 22 and 16 channels
test-sel:
	$(call unit_pair,sel,$(SEL_TEST_FILES),--channels 22 --seed 11,--channels 16 --seed 12)
