[gold]
read_slang -D SYNTHESIS -I gold/rtl/include -I gold/rtl/pkg gold/rtl/pkg/wci_cfg_pkg_large.sv gold/rtl/pkg/wci_pkg.sv gold/rtl/lib/wci_clock_gate.sv gold/rtl/lib/wci_mul.sv gold/rtl/lib/wci_ram_1p.sv gold/rtl/map/wci_map_table.sv gold/rtl/map/wci_map.sv --top wci_map
prep -top wci_map
delete -port wci_map/o:* wci_map/w:map_o %d
opt_clean -purge
memory_map

[gate]
read_slang -D SYNTHESIS -I gate/rtl/include -I gate/rtl/pkg gate/rtl/pkg/wci_cfg_pkg_large.sv gate/rtl/pkg/wci_pkg.sv gate/rtl/lib/wci_clock_gate.sv gate/rtl/lib/wci_mul.sv gate/rtl/lib/wci_ram_1p.sv gate/rtl/map/wci_map_table.sv gate/rtl/map/wci_map.sv --top wci_map
prep -top wci_map
delete -port wci_map/o:* wci_map/w:map_o %d
opt_clean -purge
memory_map

[strategy sat]
use sat
depth 5
