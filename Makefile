BUILD_DIR ?= build
BUILDS := large small
PDK_ROOT ?= /opt/pdk
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
MACRO_MODELS := dv/lib/RM_IHPSG13_1P_256x16_c2_bm_bist.sv dv/lib/RM_IHPSG13_1P_256x48_c2_bm_bist.sv \
	dv/lib/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
JOBS ?= $(shell nproc)

# testbench builds: assertions on, random initial state
VERILATOR_TB := verilator --binary --timing --assert -j $(JOBS) \
	$(if $(filter 0,$(COVERAGE)),,--coverage-line --coverage-user --output-split-cfuncs 2000) \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS -O1 -Irtl/include -Irtl/pkg
SIM_ARGS := +verilator+rand+reset+2

# Recipes shared by the unit tests. The first argument is the unit, which names its testbench
# (tb_<unit>), its scripts in dv/unit/<unit> and its folder below BUILD_DIR.

# one case file per build, the build is the stem: unit, sources, extra options
define unit_cases
@mkdir -p $(BUILD_DIR)/$(1)/$*
python3 dv/unit/$(1)/gen_$(1)_cases.py --build $* --seed 1 --out $(BUILD_DIR)/$(1)/$*/cases.txt
$(VERILATOR_TB) --timescale 1ns/1ps --top-module tb_$(1) --Mdir $(BUILD_DIR)/$(1)/$* \
	$(3) rtl/pkg/wci_cfg_pkg_$*.sv $(2) > $(BUILD_DIR)/$(1)/$*/build.log 2>&1 \
	|| { tail -n 40 $(BUILD_DIR)/$(1)/$*/build.log; exit 1; }
$(BUILD_DIR)/$(1)/$*/Vtb_$(1) $(SIM_ARGS) +verilator+coverage+file+$(BUILD_DIR)/$(1)/$*/coverage.dat \
	+cases=$(BUILD_DIR)/$(1)/$*/cases.txt
endef

# both builds from one recipe: unit, sources, case arguments of the large and of the small build
define unit_pair
mkdir -p $(BUILD_DIR)/$(1)/large $(BUILD_DIR)/$(1)/small
python3 dv/unit/$(1)/$(1)_cases.py $(3) --out $(BUILD_DIR)/$(1)/large/cases.txt
python3 dv/unit/$(1)/$(1)_cases.py $(4) --out $(BUILD_DIR)/$(1)/small/cases.txt
$(VERILATOR_TB) --top-module tb_$(1) --Mdir $(BUILD_DIR)/$(1)/large/obj \
	-o tb_$(1) rtl/pkg/wci_cfg_pkg_large.sv $(2)
$(VERILATOR_TB) --top-module tb_$(1) --Mdir $(BUILD_DIR)/$(1)/small/obj \
	-o tb_$(1) rtl/pkg/wci_cfg_pkg_small.sv $(2)
$(BUILD_DIR)/$(1)/large/obj/tb_$(1) $(SIM_ARGS) +verilator+coverage+file+$(BUILD_DIR)/$(1)/large/coverage.dat \
	+verilator+seed+5 \
	+cases=$(BUILD_DIR)/$(1)/large/cases.txt
$(BUILD_DIR)/$(1)/small/obj/tb_$(1) $(SIM_ARGS) +verilator+coverage+file+$(BUILD_DIR)/$(1)/small/coverage.dat \
	+verilator+seed+6 \
	+cases=$(BUILD_DIR)/$(1)/small/cases.txt
endef

# stimulus from the unit model, which also checks the output, the build is the stem: unit, sources
define unit_model
@mkdir -p $(BUILD_DIR)/$(1)/$*
python3 dv/unit/$(1)/$(1)_model.py gen $(BUILD_DIR)/$(1)/$* $*
$(VERILATOR_TB) --top-module tb_$(1) -Mdir $(BUILD_DIR)/$(1)/$*/obj -o tb_$(1) \
	rtl/pkg/wci_cfg_pkg_$*.sv $(2) dv/unit/$(1)/tb_$(1).sv > $(BUILD_DIR)/$(1)/$*/build.log
$(BUILD_DIR)/$(1)/$*/obj/tb_$(1) $(SIM_ARGS) +verilator+coverage+file+$(BUILD_DIR)/$(1)/$*/coverage.dat \
	+stim=$(BUILD_DIR)/$(1)/$*/stimulus.txt \
	+out=$(BUILD_DIR)/$(1)/$*/output.txt
python3 dv/unit/$(1)/$(1)_model.py check $(BUILD_DIR)/$(1)/$* $*
endef

# both builds compiled in parallel, then every scenario on each: unit, sources, scenarios
define unit_scenarios
@set -e; for b in large small; do \
  mkdir -p $(BUILD_DIR)/$(1)/$$b; \
  ( $(VERILATOR_TB) --top-module tb_$(1) -Mdir $(BUILD_DIR)/$(1)/$$b/obj -o tb_$(1) \
    rtl/pkg/wci_cfg_pkg_$$b.sv rtl/pkg/wci_pkg.sv $(2) dv/unit/$(1)/tb_$(1).sv \
    > $(BUILD_DIR)/$(1)/$$b/build.log 2>&1; echo $$? > $(BUILD_DIR)/$(1)/$$b/build.rc ) & \
done; wait; \
for b in large small; do \
  if [ "$$(cat $(BUILD_DIR)/$(1)/$$b/build.rc)" != 0 ]; then \
    tail -n 30 $(BUILD_DIR)/$(1)/$$b/build.log; exit 1; fi; \
  for c in $(3); do \
    out=$(BUILD_DIR)/$(1)/$$b/$$c; \
    python3 -B dv/unit/$(1)/$(1)_test.py gen $$b $$c $$out; \
    $(BUILD_DIR)/$(1)/$$b/obj/tb_$(1) $(SIM_ARGS) +verilator+coverage+file+$$out.dat \
      +scenario=$$out.scn +out=$$out.obs \
      > $$out.log 2>&1 || { tail -n 20 $$out.log; exit 1; }; \
    if grep -q "%Error" $$out.log; then grep "%Error" $$out.log | head; exit 1; fi; \
    printf "%s " $$b; python3 -B dv/unit/$(1)/$(1)_test.py check $$b $$c $$out; \
  done; \
done
endef

TESTS :=
-include $(wildcard dv/unit/*/test.mk)
-include dv/tb/test.mk
-include dv/tb/bil.mk
-include dv/model/bil.mk
-include dv/model/aco.mk

.PHONY: all lint elab test $(TESTS)
all: lint elab test

lint: lint-format $(addprefix lint-,$(BUILDS))

# every rtl file must already be in verible's format
.PHONY: lint-format
lint-format:
	@status=0; for file in $(wildcard rtl/*/*.sv rtl/*/*.svh); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

lint-%:
	verilator --lint-only -Wall --top-module wci_top -f rtl/wci_$*.f $(MACRO_MODELS) syn/lint_waivers.vlt
	slang --std=latest -q --top wci_top -f rtl/wci_$*.f $(MACRO_MODELS)

elab: $(addprefix elab-,$(BUILDS))
elab-%:
	mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp BUILD=$* SRAM_DIR=$(SRAM_DIR) yosys -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl

TEST_JOBS ?= $(JOBS)
SUITE_UNITS := $(patsubst %,$(BUILD_DIR)/results/%.status,$(filter-out test-top-% test-gates-%,$(TESTS)))
SUITE_CHECKS := $(patsubst %,$(BUILD_DIR)/results/%.status,$(filter test-top-% test-gates-%,$(TESTS)))
SUITE_RUNS := $(call suite_order,$(TOP_RUNS) $(SUITE_UNITS))

# The top-level binaries and programs are made first. make coverage takes the unit data files that are
# newer than their log, so that log must be complete before any unit test starts. One parallel make then
# starts the simulations and unit tests in the order of SUITE_ORDER and checks each top-level test as
# soon as its runs have ended.
test:
	@mkdir -p $(BUILD_DIR)/results
	@if [ -z "$(TESTS)" ]; then echo "no tests found"; exit 1; fi
	@rm -f $(BUILD_DIR)/results/*.status $(BUILD_DIR)/results/top-broken
	@$(MAKE) --no-print-directory -j $(JOBS) top-builds > $(BUILD_DIR)/results/top-runs.log 2>&1 || \
	  { tail -n 40 $(BUILD_DIR)/results/top-runs.log; touch $(BUILD_DIR)/results/top-broken; }
	@goals="$(SUITE_UNITS)"; test -f $(BUILD_DIR)/results/top-broken || goals="$(SUITE_RUNS) $(SUITE_CHECKS)"; \
	if [ -n "$$goals" ]; then $(MAKE) --no-print-directory -k -j $(TEST_JOBS) $$goals > $(BUILD_DIR)/results/suite.log 2>&1; fi; \
	if [ -f $(BUILD_DIR)/results/top-broken ]; then for t in $(filter test-top-% test-gates-%,$(TESTS)); do \
	  case $$t in \
	  test-top-*) cp $(BUILD_DIR)/results/top-runs.log $(BUILD_DIR)/results/$$t.log; echo 1 > $(BUILD_DIR)/results/$$t.status;; \
	  *) $(MAKE) --no-print-directory $$t > $(BUILD_DIR)/results/$$t.log 2>&1; echo $$? > $(BUILD_DIR)/results/$$t.status;; \
	  esac; \
	done; fi
	@failed=""; for t in $(TESTS); do \
	  if [ "`cat $(BUILD_DIR)/results/$$t.status 2>/dev/null`" = "0" ]; then \
	    echo "PASS $$t"; \
	  elif grep -qx "$$t" dv/known_failures.txt; then \
	    echo "FAIL $$t (known issue)"; \
	  else \
	    echo "FAIL $$t"; tail -n 30 $(BUILD_DIR)/results/$$t.log; failed="$$failed $$t"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi

# One test of the suite, with its runs already made. The suite keeps going past a failed run, but the
# test itself stops at its first error as before.
$(BUILD_DIR)/results/%.status:
	@$(MAKE) --no-print-directory --no-keep-going $* TOP_BATCH=0 > $(BUILD_DIR)/results/$*.log 2>&1; \
	echo $$? > $@

# release flow
FLOW_HOME ?= /opt/orfs/flow
SYN_TOP ?= wci_top
SYN_BUILD ?= large
SYN_WORK ?= $(abspath $(BUILD_DIR))/syn
ORFS := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(SYN_WORK) DESIGN_NAME=$(SYN_TOP) WCI_BUILD=$(SYN_BUILD) PDK_ROOT=$(PDK_ROOT)

.PHONY: synth pnr-unit
synth:
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=synth_report

pnr-unit:
	$(ORFS) finish

# the block is past the 40,000 cells that one layout takes, so it is laid out unit by unit. wci_fft
# and wci_bil have the same netlist in both builds, and only the large build has wci_aco.
PNR_UNITS_large := ctl pdm fe fft env feat tree arb sel map stim link bil aco
PNR_UNITS_small := ctl pdm fe env feat tree arb sel map stim link
PNR_WORK ?= $(abspath $(BUILD_DIR))/pnr
PNR_RUNS := $(foreach build,large small,$(addprefix pnr-$(build)-,$(PNR_UNITS_$(build))))

.PHONY: pnr $(PNR_RUNS)
pnr: $(PNR_RUNS)

$(PNR_RUNS): pnr-%:
	$(MAKE) --no-print-directory pnr-unit pnr-report SYN_BUILD=$(firstword $(subst -, ,$*)) \
		SYN_TOP=wci_$(lastword $(subst -, ,$*)) SYN_WORK=$(PNR_WORK)/$*

# reads a finished layout below SYN_WORK and writes only the log of its own run below BUILD_DIR
.PHONY: pnr-report
pnr-report:
	@mkdir -p $(abspath $(BUILD_DIR))/pnr-report
	$(ORFS) run RUN_SCRIPT=$(abspath syn/pnr_report.tcl) LOG_DIR=$(abspath $(BUILD_DIR))/pnr-report \
		RUN_LOG_NAME_STEM=$(SYN_TOP)_$(SYN_BUILD)

# gate-level checks of the synthesized netlist
include dv/gl/gl.mk

# formal proofs
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))

.PHONY: formal $(FORMAL_TARGETS)
formal: $(FORMAL_TARGETS) equiv-env
	@test -n "$(FORMAL_PROOFS)" || { echo "no formal proofs found"; exit 1; }

# every task of a proof must pass, an undecided or timed-out task fails
$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(BUILD_DIR)/formal
	@if sby -f --prefix $(BUILD_DIR)/formal/$* dv/formal/$*.sby > $(BUILD_DIR)/formal/$*.log 2>&1; then \
	  grep -h "DONE (" $(BUILD_DIR)/formal/$*.log | sed 's/^SBY [0-9:]* //'; \
	else \
	  grep -h "DONE (\|Assert failed\|failed assertion\|unreached\|ERROR" $(BUILD_DIR)/formal/$*.log \
	    | sed 's/^SBY [0-9:]* //'; \
	  echo "FAIL $*"; exit 1; \
	fi

# wci_env as the synthesis frontend reads it, against a copy whose two narrowings of signed products
# are zero-extending concatenations
EQUIV_CELL_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib

.PHONY: equiv-env $(addprefix equiv-env-,$(BUILDS))
equiv-env: $(addprefix equiv-env-,$(BUILDS))

$(addprefix equiv-env-,$(BUILDS)): equiv-env-%:
	@mkdir -p $(BUILD_DIR)/equiv-env/$*
	@if TMPDIR=/tmp BUILD=$* WORK=$(BUILD_DIR)/equiv-env/$* CELL_LIB=$(EQUIV_CELL_LIB) \
	  yosys -q -l $(BUILD_DIR)/equiv-env/$*.log -c syn/equiv_env.tcl > /dev/null 2>&1; then \
	  grep -h "Equivalence successfully proven" $(BUILD_DIR)/equiv-env/$*.log | sed 's/^ */$*: /'; \
	else \
	  grep -h "ERROR\|Unproven" $(BUILD_DIR)/equiv-env/$*.log | head -n 20; \
	  echo "FAIL equiv-env-$*"; exit 1; \
	fi

# mutation testing
.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS) --out $(BUILD_DIR)/mutants

# activity over the full 0.5 s workload, outside make test
.PHONY: activity-full
activity-full: $(BUILD_DIR)/activity-full/sim.status
	@tail -n 6 $(BUILD_DIR)/activity-full/sim.log
	$(TOP_CHECK) activity-full large $(BUILD_DIR)/activity-full `cat $<`

.PHONY: activity-full-aco
activity-full-aco: $(BUILD_DIR)/activity-full-aco/sim.status
	@tail -n 6 $(BUILD_DIR)/activity-full-aco/sim.log
	$(TOP_CHECK) activity-full-aco large $(BUILD_DIR)/activity-full-aco `cat $<`

# coverage
COVERAGE ?= 1
COVERAGE_RUNS := \
	$(foreach unit,arb ctl env fe feat map pdm sel tree,$(foreach build,$(BUILDS),test-$(unit):$(unit)/$(build)/coverage.dat)) \
	test-fft:fft/coverage.dat \
	$(foreach build,$(BUILDS),$(foreach case,$(LINK_CASES),test-link:link/$(build)/$(case).dat)) \
	$(foreach build,$(BUILDS),$(foreach case,$(STIM_CASES),test-stim:stim/$(build)/$(case).dat)) \
	$(foreach build,$(BUILDS),$(foreach case,$(BIL_CASES),test-bil:bil/$(build)/$(case).dat)) \
	$(foreach case,$(ACO_CASES),test-aco:aco/large/$(case).dat) \
	$(foreach name,$(TOP_NAMES),test-top-$(name):$(name)/coverage.dat)

# reads the data files left by the last make test
.PHONY: coverage
coverage:
	@python3 dv/coverage/coverage.py --build-dir $(BUILD_DIR) --out $(BUILD_DIR)/coverage \
		--tests "$(filter-out test-gates-% $(MODEL_TESTS),$(TESTS))" $(COVERAGE_RUNS)
