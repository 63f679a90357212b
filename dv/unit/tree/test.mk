TESTS += test-tree

TREE_RTL := rtl/pkg/wci_pkg.sv rtl/lib/wci_clock_gate.sv rtl/lib/wci_ram_1p.sv $(MACRO_MODELS) \
	rtl/tree/wci_tree_engine.sv rtl/tree/wci_tree.sv dv/unit/tree/tb_tree.sv

# both builds, each against its own case file
.PHONY: test-tree test-tree-large test-tree-small
test-tree: test-tree-large test-tree-small

test-tree-large test-tree-small: test-tree-%:
	$(call unit_cases,tree,$(TREE_RTL),$(if $(filter small,$*),-DTB_TREE_FLOPS))
