TESTS += test-map

MAP_TEST_FILES := rtl/pkg/wci_pkg.sv rtl/lib/wci_clock_gate.sv rtl/lib/wci_mul.sv \
	rtl/map/wci_map_table.sv rtl/map/wci_map.sv dv/unit/map/tb_map.sv

# both builds: 8 strategies and 22 channels, 4 strategies and 16 channels
test-map:
	$(call unit_pair,map,$(MAP_TEST_FILES),--strategies 8 --channels 22 --electrodes 22 --seed 23, \
		--strategies 4 --channels 16 --electrodes 16 --seed 24)
