[gold]
read_slang -D SYNTHESIS -I gold/rtl/include -I gold/rtl/pkg gold/rtl/pkg/wci_cfg_pkg_large.sv gold/rtl/pkg/wci_pkg.sv gold/rtl/aco/wci_aco_fade.sv --top wci_aco_fade
prep -top wci_aco_fade

[gate]
read_slang -D SYNTHESIS -I gate/rtl/include -I gate/rtl/pkg gate/rtl/pkg/wci_cfg_pkg_large.sv gate/rtl/pkg/wci_pkg.sv gate/rtl/aco/wci_aco_fade.sv --top wci_aco_fade
prep -top wci_aco_fade

[strategy sat]
use sat
depth 5
