TESTS += test-ctl

CTL_TB_FILES := rtl/lib/wci_clock_gate.sv rtl/lib/wci_sync.sv rtl/lib/wci_strobe_sync.sv \
	rtl/ctl/wci_ctl_timebase.sv rtl/ctl/wci_ctl_config.sv rtl/ctl/wci_ctl_regs.sv rtl/ctl/wci_ctl.sv \
	dv/unit/ctl/tb_wci_ctl.sv

test-ctl: $(addprefix test-ctl-,$(BUILDS)) test-ctl-header

# register header against the package layouts
test-ctl-header:
	python3 dv/unit/ctl/check_regs_h.py $(BUILD_DIR)/ctl/header

test-ctl-%:
	mkdir -p $(BUILD_DIR)/ctl/$*
	$(VERILATOR_TB) --timescale 1ns/1ps --top-module tb_wci_ctl --Mdir $(BUILD_DIR)/ctl/$* -o tb_wci_ctl \
		rtl/pkg/wci_cfg_pkg_$*.sv rtl/pkg/wci_pkg.sv $(CTL_TB_FILES)
	$(BUILD_DIR)/ctl/$*/tb_wci_ctl $(SIM_ARGS) +verilator+coverage+file+$(BUILD_DIR)/ctl/$*/coverage.dat
