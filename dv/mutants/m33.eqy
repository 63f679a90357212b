[gold]
read_slang -D SYNTHESIS -I gold/rtl/include -I gold/rtl/pkg gold/rtl/pkg/wci_cfg_pkg_large.sv gold/rtl/pkg/wci_pkg.sv gold/rtl/lib/wci_mul.sv gold/rtl/stim/wci_stim_divider.sv gold/rtl/stim/wci_stim_fifo.sv gold/rtl/stim/wci_stim_sched.sv gold/rtl/stim/wci_stim_checker.sv gold/rtl/stim/wci_stim.sv --top wci_stim
prep -top wci_stim

[gate]
read_slang -D SYNTHESIS -I gate/rtl/include -I gate/rtl/pkg gate/rtl/pkg/wci_cfg_pkg_large.sv gate/rtl/pkg/wci_pkg.sv gate/rtl/lib/wci_mul.sv gate/rtl/stim/wci_stim_divider.sv gate/rtl/stim/wci_stim_fifo.sv gate/rtl/stim/wci_stim_sched.sv gate/rtl/stim/wci_stim_checker.sv gate/rtl/stim/wci_stim.sv --top wci_stim
prep -top wci_stim

[strategy sat]
use sat
depth 5
