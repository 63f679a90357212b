`verilator_config

// both build packages declare wci_cfg_pkg, each in a file named after its build
lint_off -rule DECLFILENAME -file "*wci_cfg_pkg_*.sv"

// the assertion macros sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET

// the acoustic output constants have no user in the small build, which has no wci_aco
lint_off -rule UNUSEDPARAM -file "*wci_aco_types.svh"
