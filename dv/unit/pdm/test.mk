TESTS += test-pdm

PDM_UNIT_FILES := rtl/lib/wci_clock_gate.sv rtl/lib/wci_mul.sv rtl/lib/wci_da_filter.sv \
	rtl/pdm/wci_pdm_coef_pkg.sv rtl/pdm/wci_pdm_cic.sv rtl/pdm/wci_pdm_halfband.sv rtl/pdm/wci_pdm.sv \
	dv/unit/pdm/tb_pdm.sv

# one run per build in parallel: two microphones with accessory, one microphone without
test-pdm:
	@pids=""; for build in large small; do \
	  ( set -e; dir=$(BUILD_DIR)/pdm/$$build; mics=2; accessory=1; \
	    if [ $$build = small ]; then mics=1; accessory=0; fi; \
	    mkdir -p $$dir; rm -f $$dir/*.log $$dir/result.txt; \
	    python3 -B dv/unit/pdm/gen_pdm.py --out $$dir --mics $$mics; \
	    $(VERILATOR_TB) rtl/pkg/wci_cfg_pkg_$$build.sv rtl/pkg/wci_pkg.sv $(PDM_UNIT_FILES) \
	      --top-module tb_pdm -Mdir $$dir/obj -o tb_pdm > $$dir/build.log 2>&1; \
	    $$dir/obj/tb_pdm $(SIM_ARGS) +verilator+coverage+file+$$dir/coverage.dat \
	      +in=$$dir +out=$$dir/result.txt \
	      $$(cat $$dir/plusargs.txt) > $$dir/sim.log 2>&1; \
	    python3 -B dv/unit/pdm/check_pdm.py --dir $$dir --result $$dir/result.txt --mics $$mics \
	      --accessory $$accessory > $$dir/check.log 2>&1 ) & \
	  pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	for build in large small; do \
	  dir=$(BUILD_DIR)/pdm/$$build; echo "== test-pdm $$build"; \
	  tail -n 20 $$dir/build.log | grep -E '%Error' || true; \
	  grep -E 'ERROR|Error|tb_pdm' $$dir/sim.log || true; cat $$dir/check.log 2>/dev/null || true; \
	done; exit $$status
