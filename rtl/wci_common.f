+incdir+rtl/include
+incdir+rtl/pkg
rtl/pkg/wci_pkg.sv
rtl/lib/wci_clock_gate.sv
rtl/lib/wci_sync.sv
rtl/lib/wci_strobe_sync.sv
rtl/lib/wci_reset_sync.sv
rtl/lib/wci_mul.sv
rtl/lib/wci_ram_1p.sv
rtl/lib/wci_da_filter.sv
rtl/ctl/wci_ctl_timebase.sv
rtl/ctl/wci_ctl_config.sv
rtl/ctl/wci_ctl_regs.sv
rtl/ctl/wci_ctl.sv
rtl/pdm/wci_pdm_coef_pkg.sv
rtl/pdm/wci_pdm_cic.sv
rtl/pdm/wci_pdm_halfband.sv
rtl/pdm/wci_pdm.sv
rtl/fe/wci_fe_coef_pkg.sv
rtl/fe/wci_fe_beam.sv
rtl/fe/wci_fe_preemph.sv
rtl/fe/wci_fe_agc.sv
rtl/fe/wci_fe.sv
rtl/fft/wci_fft_window_rom.sv
rtl/fft/wci_fft_twiddle_rom.sv
rtl/fft/wci_fft_history.sv
rtl/fft/wci_fft_butterfly.sv
rtl/fft/wci_fft.sv
rtl/env/wci_env_log_rom.sv
rtl/env/wci_env_gain_rom.sv
rtl/env/wci_env_table.sv
rtl/env/wci_env_log.sv
rtl/env/wci_env.sv
rtl/feat/wci_feat.sv
rtl/tree/wci_tree_engine.sv
rtl/tree/wci_tree.sv
rtl/arb/wci_arb.sv
rtl/sel/wci_sel_zc.sv
rtl/sel/wci_sel.sv
rtl/map/wci_map_table.sv
rtl/map/wci_map.sv
rtl/stim/wci_stim_divider.sv
rtl/stim/wci_stim_fifo.sv
rtl/stim/wci_stim_sched.sv
rtl/stim/wci_stim_checker.sv
rtl/stim/wci_stim.sv
rtl/link/wci_link_telemetry.sv
rtl/link/wci_link.sv
rtl/bil/wci_bil.sv
rtl/aco/wci_aco_table.sv
rtl/aco/wci_aco_level.sv
rtl/aco/wci_aco_fade.sv
rtl/aco/wci_aco_output.sv
rtl/aco/wci_aco.sv
rtl/top/wci_top.sv
