TESTS += test-feat

FEAT_RTL := rtl/pkg/wci_pkg.sv rtl/lib/wci_clock_gate.sv rtl/feat/wci_feat.sv

test-feat: $(addprefix test-feat-,$(BUILDS))

test-feat-%:
	$(call unit_model,feat,$(FEAT_RTL))
