TESTS += test-fe

FE_UNIT_FILES := rtl/lib/wci_clock_gate.sv rtl/lib/wci_mul.sv rtl/lib/wci_da_filter.sv \
	rtl/fe/wci_fe_coef_pkg.sv rtl/fe/wci_fe_beam.sv rtl/fe/wci_fe_preemph.sv rtl/fe/wci_fe_agc.sv \
	rtl/fe/wci_fe.sv dv/unit/fe/tb_fe.sv

# one run per build in parallel, the small build has no beamformer
test-fe:
	@pids=""; for build in large small; do \
	  ( set -e; dir=$(BUILD_DIR)/fe/$$build; small=0; \
	    if [ $$build = small ]; then small=1; fi; \
	    mkdir -p $$dir; rm -f $$dir/*.log $$dir/result.txt; \
	    python3 -B dv/unit/fe/gen_fe.py --out $$dir; \
	    $(VERILATOR_TB) rtl/pkg/wci_cfg_pkg_$$build.sv rtl/pkg/wci_pkg.sv $(FE_UNIT_FILES) \
	      --top-module tb_fe -Mdir $$dir/obj -o tb_fe > $$dir/build.log 2>&1; \
	    $$dir/obj/tb_fe $(SIM_ARGS) +verilator+coverage+file+$$dir/coverage.dat \
	      +in=$$dir/stim.hex +out=$$dir/result.txt \
	      $$(cat $$dir/plusargs.txt) > $$dir/sim.log 2>&1; \
	    python3 -B dv/unit/fe/check_fe.py --dir $$dir --result $$dir/result.txt --small $$small \
	      > $$dir/check.log 2>&1 ) & \
	  pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	for build in large small; do \
	  dir=$(BUILD_DIR)/fe/$$build; echo "== test-fe $$build"; \
	  tail -n 20 $$dir/build.log | grep -E '%Error' || true; \
	  grep -E 'ERROR|Error|tb_fe' $$dir/sim.log || true; cat $$dir/check.log 2>/dev/null || true; \
	done; exit $$status
