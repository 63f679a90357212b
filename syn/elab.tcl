yosys -import

set build $::env(BUILD)
set top [expr {[info exists ::env(TOP)] ? $::env(TOP) : "wci_top"}]
set files [expr {[info exists ::env(FILES)] ? $::env(FILES) : "-f rtl/wci_$build.f"}]

# macros and the clock-gate cell are black boxes, so any latch left is unintended
read_slang -D SYNTHESIS {*}$files \
  dv/lib/RM_IHPSG13_1P_256x16_c2_bm_bist.sv dv/lib/RM_IHPSG13_1P_256x48_c2_bm_bist.sv \
  dv/lib/RM_IHPSG13_1P_512x32_c2_bm_bist.sv \
  --blackboxed-module RM_IHPSG13_1P_256x16_c2_bm_bist \
  --blackboxed-module RM_IHPSG13_1P_256x48_c2_bm_bist \
  --blackboxed-module RM_IHPSG13_1P_512x32_c2_bm_bist \
  --blackboxed-module wci_clock_gate \
  --top $top
hierarchy -check -top $top
yosys proc
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
flatten
opt_clean
check -assert
stat
