[gold]
read_slang -D SYNTHESIS -I gold/rtl/include -I gold/rtl/pkg gold/rtl/pkg/wci_cfg_pkg_large.sv gold/rtl/pkg/wci_pkg.sv gold/rtl/lib/wci_clock_gate.sv gold/rtl/lib/wci_sync.sv gold/rtl/lib/wci_strobe_sync.sv gold/rtl/ctl/wci_ctl_timebase.sv gold/rtl/ctl/wci_ctl_config.sv gold/rtl/ctl/wci_ctl_regs.sv gold/rtl/ctl/wci_ctl.sv --top wci_ctl
prep -top wci_ctl
delete -port wci_ctl/o:* wci_ctl/w:status_o %d
opt_clean -purge
memory_map

[gate]
read_slang -D SYNTHESIS -I gate/rtl/include -I gate/rtl/pkg gate/rtl/pkg/wci_cfg_pkg_large.sv gate/rtl/pkg/wci_pkg.sv gate/rtl/lib/wci_clock_gate.sv gate/rtl/lib/wci_sync.sv gate/rtl/lib/wci_strobe_sync.sv gate/rtl/ctl/wci_ctl_timebase.sv gate/rtl/ctl/wci_ctl_config.sv gate/rtl/ctl/wci_ctl_regs.sv gate/rtl/ctl/wci_ctl.sv --top wci_ctl
prep -top wci_ctl
delete -port wci_ctl/o:* wci_ctl/w:status_o %d
opt_clean -purge
memory_map

[strategy sat]
use sat
depth 5
