TESTS += test-aco

ACO_CASES := biquad gain modulator enable changes fade_shift clocking
ACO_RTL := rtl/lib/wci_clock_gate.sv rtl/lib/wci_mul.sv rtl/lib/wci_ram_1p.sv dv/formal/wci_aco_fade_sva.sv \
	dv/lib/RM_IHPSG13_1P_256x16_c2_bm_bist.sv $(sort $(wildcard rtl/aco/*.sv))

# The small build has no wci_aco, so only the large build is run. Every scenario runs and is
# checked even after a failing one, and the target fails if any of them did.
.PHONY: test-aco
test-aco:
	@dir=$(BUILD_DIR)/aco/large; mkdir -p $$dir; \
	$(VERILATOR_TB) --top-module tb_aco -Mdir $$dir/obj -o tb_aco \
	  rtl/pkg/wci_cfg_pkg_large.sv rtl/pkg/wci_pkg.sv $(ACO_RTL) dv/unit/aco/tb_aco.sv \
	  > $$dir/build.log 2>&1 || { tail -n 30 $$dir/build.log; exit 1; }; \
	status=0; seed=0; for c in $(ACO_CASES); do \
	  out=$$dir/$$c; rm -f $$out.obs; seed=$$((seed + 1)); \
	  python3 -B dv/unit/aco/aco_test.py gen large $$c $$out || { status=1; continue; }; \
	  if ! $$dir/obj/tb_aco $(SIM_ARGS) +verilator+seed+$$seed +verilator+coverage+file+$$out.dat \
	      +scenario=$$out.scn +out=$$out.obs > $$out.log 2>&1; then \
	    echo "$$c: simulation failed"; tail -n 20 $$out.log; status=1; continue; fi; \
	  if grep -q "%Error" $$out.log; then echo "$$c: assertion errors"; grep "%Error" $$out.log | head; status=1; fi; \
	  python3 -B dv/unit/aco/aco_test.py check large $$c $$out || status=1; \
	done; exit $$status
