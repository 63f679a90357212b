TESTS += test-link

LINK_CASES := frames telemetry answer_edge meet
LINK_RTL := rtl/lib/wci_clock_gate.sv rtl/link/wci_link_telemetry.sv rtl/link/wci_link.sv \
	dv/formal/wci_link_sva.sv

.PHONY: test-link
test-link:
	@set -e; for b in large small; do \
	  mkdir -p $(BUILD_DIR)/link/$$b; \
	  ( $(VERILATOR_TB) --top-module tb_link -Mdir $(BUILD_DIR)/link/$$b/obj -o tb_link \
	    rtl/pkg/wci_cfg_pkg_$$b.sv rtl/pkg/wci_pkg.sv $(LINK_RTL) dv/unit/link/tb_link.sv \
	    > $(BUILD_DIR)/link/$$b/build.log 2>&1; echo $$? > $(BUILD_DIR)/link/$$b/build.rc ) & \
	done; wait; \
	for b in large small; do \
	  if [ "$$(cat $(BUILD_DIR)/link/$$b/build.rc)" != 0 ]; then \
	    tail -n 30 $(BUILD_DIR)/link/$$b/build.log; exit 1; fi; \
	  for c in $(LINK_CASES); do \
	    out=$(BUILD_DIR)/link/$$b/$$c; \
	    python3 -B dv/unit/link/link_test.py gen $$b $$c $$out; \
	    $(BUILD_DIR)/link/$$b/obj/tb_link $(SIM_ARGS) +verilator+coverage+file+$$out.dat \
	      +scenario=$$out.scn +out=$$out.obs \
	      > $$out.log 2>&1 || { tail -n 20 $$out.log; exit 1; }; \
	    if grep -q "%Error" $$out.log; then grep "%Error" $$out.log | head; exit 1; fi; \
	    printf "%s " $$b; python3 -B dv/unit/link/link_test.py check $$b $$c $$out; \
	  done; \
	done
