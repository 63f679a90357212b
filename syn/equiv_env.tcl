yosys -import

set build $::env(BUILD)
set work $::env(WORK)
set cell_lib $::env(CELL_LIB)

# copy with zero-extending concatenations
proc replace_once {text old new} {
  set first [string first $old $text]
  if {$first < 0 || [string first $old $text [expr {$first + 1}]] >= 0} {
    error "expected exactly one instance of: $old"
  }
  return [string replace $text $first [expr {$first + [string length $old] - 1}] $new]
}

set handle [open rtl/env/wci_env.sv]
set text [read $handle]
close $handle

set text [replace_once $text \
  {PowerW'(re_square[PowerW-2:0]) + PowerW'(im_square[PowerW-2:0])} \
  {{1'b0, re_square[PowerW-2:0]} + {1'b0, im_square[PowerW-2:0]}}]
set text [replace_once $text \
  {ENV_ACC_W'(weighted[WeightedW-2:0])} \
  {{{(ENV_ACC_W - WeightedW + 1){1'b0}}, weighted[WeightedW-2:0]}}]

file mkdir $work
set handle [open $work/wci_env.sv w]
puts -nonewline $handle $text
close $handle

# both read like the flow reads the unit
set sources [list rtl/pkg/wci_cfg_pkg_$build.sv rtl/pkg/wci_pkg.sv rtl/lib/wci_clock_gate.sv \
  rtl/lib/wci_mul.sv rtl/env/wci_env_log_rom.sv rtl/env/wci_env_gain_rom.sv \
  rtl/env/wci_env_table.sv rtl/env/wci_env_log.sv]

proc read_unit {name env_file} {
  global sources cell_lib
  read_liberty -overwrite -setattr liberty_cell -lib $cell_lib
  set boxes {}
  foreach cell [tee -q -s result.string select -list-mod =A:liberty_cell] {
    lappend boxes --blackboxed-module $cell
  }
  read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top wci_env \
    -Irtl/include -Irtl/pkg -D SYNTHESIS -D WCI_SG13G2 {*}$sources $env_file {*}$boxes
  setattr -unset init
  prep -top wci_env
  hierarchy -top wci_env -purge_lib
  memory_map
  flatten
  opt_clean
  yosys rename wci_env $name
  design -stash $name
}

read_unit gold rtl/env/wci_env.sv
read_unit gate $work/wci_env.sv

# equivalence
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_status -assert
