TESTS += test-env

ENV_RTL := rtl/pkg/wci_pkg.sv rtl/lib/wci_clock_gate.sv rtl/lib/wci_mul.sv \
	rtl/env/wci_env_log_rom.sv rtl/env/wci_env_gain_rom.sv rtl/env/wci_env_table.sv \
	rtl/env/wci_env_log.sv rtl/env/wci_env.sv

test-env: $(addprefix test-env-,$(BUILDS))

test-env-%:
	$(call unit_model,env,$(ENV_RTL))
