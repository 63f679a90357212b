[tasks]
prove
cover

[options]
timeout 480
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I rtl/include -I rtl/pkg rtl/pkg/wci_cfg_pkg_small.sv rtl/pkg/wci_pkg.sv rtl/ctl/wci_ctl_timebase.sv dv/formal/wci_ctl_timebase_formal.sv --top wci_ctl_timebase_formal
cover: read_slang -D SYNTHESIS -D COVER -I rtl/include -I rtl/pkg rtl/pkg/wci_cfg_pkg_small.sv rtl/pkg/wci_pkg.sv rtl/ctl/wci_ctl_timebase.sv dv/formal/wci_ctl_timebase_formal.sv --top wci_ctl_timebase_formal
prep -top wci_ctl_timebase_formal

[files]
rtl/include/wci_assert.svh rtl/include/wci_assert.svh
rtl/pkg/wci_cfg_pkg_small.sv rtl/pkg/wci_cfg_pkg_small.sv
rtl/pkg/wci_pkg.sv rtl/pkg/wci_pkg.sv
rtl/pkg/wci_ctl_types.svh rtl/pkg/wci_ctl_types.svh
rtl/pkg/wci_pdm_types.svh rtl/pkg/wci_pdm_types.svh
rtl/pkg/wci_fe_types.svh rtl/pkg/wci_fe_types.svh
rtl/pkg/wci_fft_types.svh rtl/pkg/wci_fft_types.svh
rtl/pkg/wci_env_types.svh rtl/pkg/wci_env_types.svh
rtl/pkg/wci_feat_types.svh rtl/pkg/wci_feat_types.svh
rtl/pkg/wci_tree_types.svh rtl/pkg/wci_tree_types.svh
rtl/pkg/wci_arb_types.svh rtl/pkg/wci_arb_types.svh
rtl/pkg/wci_sel_types.svh rtl/pkg/wci_sel_types.svh
rtl/pkg/wci_map_types.svh rtl/pkg/wci_map_types.svh
rtl/pkg/wci_stim_types.svh rtl/pkg/wci_stim_types.svh
rtl/pkg/wci_link_types.svh rtl/pkg/wci_link_types.svh
rtl/pkg/wci_bil_types.svh rtl/pkg/wci_bil_types.svh
rtl/pkg/wci_aco_types.svh rtl/pkg/wci_aco_types.svh
rtl/ctl/wci_ctl_timebase.sv rtl/ctl/wci_ctl_timebase.sv
dv/formal/wci_ctl_timebase_formal.sv dv/formal/wci_ctl_timebase_formal.sv
