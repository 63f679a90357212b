# the port assertions of wci_link and wci_arb are bound to the unit instances by their own files
TOP_TB_SOURCES := dv/tb/wci_tb_pkg.sv dv/tb/wci_tb_pdm.sv dv/tb/wci_tb_tdm.sv dv/tb/wci_tb_apb.sv \
	dv/tb/wci_tb_implant.sv dv/tb/wci_tb_bt.sv dv/tb/wci_tb_monitor.sv dv/tb/wci_tb_rcv.sv dv/tb/wci_tb_trace.sv \
	dv/unit/bil/wci_bil_logger.sv dv/tb/wci_tb.sv dv/formal/wci_link_sva.sv dv/formal/wci_arb_sva.sv
TOP_RTL_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f)
# included by wci_tb, so that the two-processor bench counts its gates as well
TOP_TB_INCLUDES := dv/tb/wci_tb_gates.sv
TOP_MODEL_SOURCES := dv/model/wci_model.py dv/model/wci_regs.py $(wildcard dv/tests/cases/*.py)
TOP_GEN := python3 dv/tests/cases/gen_top.py
TOP_CHECK := python3 dv/model/check_top.py
TOP_COMPARE := python3 dv/model/compare_trace.py
TOP_FLIST_large ?= rtl/wci_large.f
TOP_FLIST_small ?= rtl/wci_small.f
TOP_SIM_ARGS := $(SIM_ARGS) +verilator+error+limit+200 +verilator+seed+1
TOP_LOGS := sim.log monitor.log link.log apb.log rcv.log coverage.dat trace.txt

# Simulation is slow next to the checks, so the first top-level test runs every simulation of the suite
# in parallel and each test then checks its own logs. TOP_BATCH=0 runs one simulation per test.
TOP_BATCH ?= 1

# test name, build, cycle limit
TOP_LIST := \
	e2e-hop4:large:5000000 \
	e2e-hop16:large:6000000 \
	e2e-hop32:large:7000000 \
	e2e-all-channel:large:6000000 \
	e2e-small:small:6000000 \
	latency:large:7000000 \
	latency-all-channel:large:7000000 \
	accuracy:large:7000000 \
	reset:large:7000000 \
	reset-small:small:7000000 \
	reset-holdoff:large:700000 \
	dr1-in-phase-hop4:large:5000000 \
	dr1-long-phase-hop32:large:7000000 \
	dr2-drop:large:5000000 \
	dr3-stim-disable:large:7000000 \
	dr4-hop-change:large:7000000 \
	dr5-reset-hop4:large:6000000 \
	dr6-reversed-map:large:6000000 \
	dr7-width-commit:large:7000000 \
	dr8-sleep:large:10000000 \
	activity:large:9000000 \
	activity-row-write:large:1500000 \
	small-hop32:small:6000000 \
	zc:large:6000000 \
	stim-backlog:large:6000000 \
	stim-worst-frame:large:1050000 \
	stim-worst-frame-small:small:1050000 \
	stim-kept-interval:large:950000 \
	stim-kept-interval-small:small:920000 \
	stim-hop-change:large:920000 \
	stim-clear-ramp:large:1200000 \
	stim-clear-take:large:1200000 \
	stim-clear-order:large:1500000 \
	stim-drop-late:large:1000000 \
	stim-drop-reuse:large:5200000 \
	telemetry:large:5000000 \
	irq-image-error:large:1500000 \
	irq-fft-overflow:small:1500000 \
	corner-swap-mid-traversal:large:6000000 \
	corner-threshold-equal:large:6000000 \
	corner-dwell-flip:large:6000000 \
	rand-large-1:large:8000000 \
	rand-large-2:large:8000000 \
	rand-large-3:large:8000000 \
	rand-large-4:large:8000000 \
	rand-small-1:small:8000000 \
	rand-small-2:small:8000000 \
	rand-large-5:large:8000000 \
	rand-small-3:small:8000000 \
	rand-small-4:small:8000000 \
	rand-large-6:large:8000000 \
	rand-small-5:small:8000000 \
	aco-response:large:3500000 \
	aco-tone:large:2850000 \
	aco-tables:large:2000000 \
	aco-delay:large:2050000 \
	aco-enable:large:2700000 \
	aco-reset:large:2800000 \
	aco-sleep:large:8800000 \
	aco-activity:large:3400000 \
	aco-small:small:1050000

top_name = $(word 1,$(subst :, ,$(1)))
top_build = $(word 2,$(subst :, ,$(1)))
top_limit = $(word 3,$(subst :, ,$(1)))
TOP_NAMES := $(foreach entry,$(TOP_LIST),$(call top_name,$(entry)))
TOP_RUNS := $(foreach name,$(TOP_NAMES),$(BUILD_DIR)/$(name)/sim.status)

# Every Vwci_tb target is built with this recipe. The arguments are the Verilator command and the
# design sources, which come ahead of the memory models and the testbench.
define tb_build
@mkdir -p $(dir $@)
$(1) $(2) $(MACRO_MODELS) $(TOP_TB_SOURCES) --top-module wci_tb \
	--timescale 1ns/1ps -Mdir $(dir $@) -o Vwci_tb > $(dir $@)/build.log 2>&1 || \
	(tail -n 40 $(dir $@)/build.log; exit 1)
endef

# one testbench binary per build, shared by the tests of that build
$(BUILD_DIR)/top-%/Vwci_tb: $(TOP_TB_SOURCES) $(TOP_TB_INCLUDES) $(TOP_RTL_SOURCES) $(MACRO_MODELS)
	$(call tb_build,$(VERILATOR_TB),-f $(TOP_FLIST_$*))

# Every sim.status target runs the testbench with this recipe. The arguments are the run folder,
# binary, plusargs, program, cycle limit, the optional outputs (coverage, trace) and empty, which
# starts the run in an empty folder instead of removing the old logs. A run records the exit status
# of the simulation, the check decides.
define sim_run
@$(if $(filter empty,$(7)),rm -rf $(1) && mkdir -p $(1),rm -f $(addprefix $(1)/,$(TOP_LOGS)))
@$(2) $(3) $(if $(filter coverage,$(6)),+verilator+coverage+file+$(1)/coverage.dat) +program=$(4) \
	$(if $(filter trace,$(6)),+port_trace=$(1)/trace.txt) +logdir=$(1) +max_cycles=$(5) \
	> $(1)/sim.log 2>&1; echo $$? > $@
endef

# program of a test, by name and build
define TOP_PROGRAM
$(BUILD_DIR)/$(1)/program.txt: $(TOP_MODEL_SOURCES)
	@rm -rf $(BUILD_DIR)/$(1) && mkdir -p $(BUILD_DIR)/$(1)
	@$(TOP_GEN) $(1) $(2) $(BUILD_DIR)/$(1)
endef

define TOP_RUN
$(call TOP_PROGRAM,$(1),$(2))

$(BUILD_DIR)/$(1)/sim.status: $(BUILD_DIR)/top-$(2)/Vwci_tb $(BUILD_DIR)/$(1)/program.txt
	$$(call sim_run,$(BUILD_DIR)/$(1),$(BUILD_DIR)/top-$(2)/Vwci_tb,$(TOP_SIM_ARGS),$(BUILD_DIR)/$(1)/program.txt,$(3),coverage trace)

TESTS += test-top-$(1)
$(BUILD_DIR)/results/test-top-$(1).status: $(BUILD_DIR)/$(1)/sim.status
test-top-$(1): $(if $(filter 1,$(TOP_BATCH)),top-runs,$(BUILD_DIR)/$(1)/sim.status)
	@tail -n 6 $(BUILD_DIR)/$(1)/sim.log
	$(TOP_CHECK) $(1) $(2) $(BUILD_DIR)/$(1) `cat $(BUILD_DIR)/$(1)/sim.status`
endef

$(foreach entry,$(TOP_LIST),$(eval $(call TOP_RUN,$(call top_name,$(entry)),$(call top_build,$(entry)),$(call top_limit,$(entry)))))

# The gates-open run repeats a test on the same binary and program with every unit clock gate forced
# open. Its port trace must match the gated run, otherwise a busy_o term is missing.
TOP_GATES := e2e-hop4 e2e-all-channel telemetry dr8-sleep e2e-small aco-tone

define TOP_GATES_RUN
$(BUILD_DIR)/$(1)-gates-open/sim.status: $(BUILD_DIR)/top-$(2)/Vwci_tb $(BUILD_DIR)/$(1)/program.txt
	$$(call sim_run,$(BUILD_DIR)/$(1)-gates-open,$(BUILD_DIR)/top-$(2)/Vwci_tb,$(TOP_SIM_ARGS) +gates_open,$(BUILD_DIR)/$(1)/program.txt,$(3),coverage trace,empty)

# after a broken batch in the suite the test fails at once instead of starting every simulation again
TESTS += test-gates-$(1)
$(BUILD_DIR)/results/test-gates-$(1).status: $(BUILD_DIR)/$(1)/sim.status $(BUILD_DIR)/$(1)-gates-open/sim.status
ifeq ($(TOP_BATCH),1)
test-gates-$(1): $(if $(wildcard $(BUILD_DIR)/results/top-broken),,top-runs)
	@test ! -f $(BUILD_DIR)/results/top-broken || { echo "top-level simulations did not run"; exit 1; }
else
test-gates-$(1): $(BUILD_DIR)/$(1)/sim.status $(BUILD_DIR)/$(1)-gates-open/sim.status
endif
	@tail -n 3 $(BUILD_DIR)/$(1)-gates-open/sim.log
	@test "`cat $(BUILD_DIR)/$(1)-gates-open/sim.status`" = 0 || { echo "gates-open simulation failed"; exit 1; }
	$(TOP_COMPARE) $(BUILD_DIR)/$(1)/trace.txt $(BUILD_DIR)/$(1)-gates-open/trace.txt
endef

$(foreach entry,$(filter $(addsuffix :%,$(TOP_GATES)),$(TOP_LIST)),$(eval $(call TOP_GATES_RUN,$(call top_name,$(entry)),$(call top_build,$(entry)),$(call top_limit,$(entry)))))
TOP_RUNS += $(foreach name,$(TOP_GATES),$(BUILD_DIR)/$(name)-gates-open/sim.status)

# Runs start in this order, longest first by the CPU times in Top-level verification, section Suite
# schedule, so that no long run starts late. Unit and two-processor tests are named by their target and
# run only in make test. A run missing from the list starts ahead of it.
SUITE_ORDER := \
	test-bil-activity-25ppm \
	test-bil-latency-25ppm \
	test-bil-holdover-long-hop32-15ppm \
	test-bil-reset-leader-near \
	test-bil-lock-hop32-10ppm \
	test-bil-hold-offset-20ppm \
	test-bil-reset-follower-near \
	test-bil-holdover-100ppm \
	test-bil-holdover-at-lock \
	test-bil-bit-errors \
	dr8-sleep-gates-open \
	test-bil-hop-one-side \
	e2e-small-gates-open \
	test-bil-sleep-one-side \
	aco-sleep \
	test-bil-hop-both-coarse-10ppm \
	test-bil-lock-hop4 \
	rand-small-2 \
	test-bil-overlap-lock-100ppm \
	e2e-small \
	rand-small-4 \
	rand-small-5 \
	test-bil \
	test-bil-holdover \
	small-hop32 \
	rand-small-1 \
	rand-small-3 \
	reset-small \
	test-bil-hop-both \
	dr8-sleep \
	test-aco \
	e2e-all-channel-gates-open \
	test-ctl \
	activity \
	dr7-width-commit \
	stim-drop-reuse \
	test-bil-hold-offset0 \
	test-bil-role-conflict \
	rand-large-1 \
	aco-tone-gates-open \
	dr4-hop-change \
	dr3-stim-disable \
	rand-large-3 \
	rand-large-6 \
	e2e-hop4-gates-open \
	e2e-hop16 \
	rand-large-2 \
	latency-all-channel \
	aco-response \
	e2e-all-channel \
	latency \
	rand-large-5 \
	accuracy \
	test-stim \
	telemetry-gates-open \
	zc \
	reset \
	dr5-reset-hop4 \
	dr1-long-phase-hop32 \
	aco-activity \
	e2e-hop32 \
	e2e-hop4 \
	dr1-in-phase-hop4 \
	rand-large-4 \
	aco-reset \
	aco-enable \
	dr2-drop \
	corner-swap-mid-traversal \
	aco-tone \
	dr6-reversed-map \
	test-tree \
	corner-threshold-equal \
	test-map \
	telemetry \
	test-bil-overlap-lock \
	test-fe \
	aco-delay \
	aco-tables \
	corner-dwell-flip \
	test-env \
	test-feat \
	test-link \
	stim-kept-interval-small \
	stim-backlog \
	aco-small \
	stim-worst-frame-small \
	test-pdm \
	test-sel \
	test-arb \
	test-fft \
	stim-clear-take \
	stim-clear-order \
	stim-drop-late \
	test-bil-model \
	test-bil-sweep \
	reset-holdoff \
	stim-clear-ramp \
	irq-fft-overflow \
	stim-worst-frame \
	stim-kept-interval \
	stim-hop-change \
	irq-image-error

SUITE_ORDER_RUNS := $(foreach name,$(SUITE_ORDER),$(if $(filter test-%,$(name)), \
	$(BUILD_DIR)/results/$(name).status,$(BUILD_DIR)/$(name)/sim.status))
suite_order = $(filter-out $(SUITE_ORDER_RUNS),$(1)) $(filter $(1),$(SUITE_ORDER_RUNS))
TOP_RUNS := $(call suite_order,$(TOP_RUNS))

# The activity over the full 0.5 s workload takes too long for the suite and runs with make
# activity-full, on a binary without coverage. Threads are left out because they run several times
# slower than one thread while the other simulations of the machine take every core.
ACTIVITY_FULL_LIMIT := 36000000
ACTIVITY_FULL_VERILATOR := $(filter-out --coverage-line --coverage-user,$(VERILATOR_TB))

$(BUILD_DIR)/activity-bin/Vwci_tb: $(TOP_TB_SOURCES) $(TOP_TB_INCLUDES) $(TOP_RTL_SOURCES) $(MACRO_MODELS)
	$(call tb_build,$(ACTIVITY_FULL_VERILATOR),-f $(TOP_FLIST_large))

$(eval $(call TOP_PROGRAM,activity-full,large))

$(BUILD_DIR)/activity-full/sim.status: $(BUILD_DIR)/activity-bin/Vwci_tb $(BUILD_DIR)/activity-full/program.txt
	$(call sim_run,$(BUILD_DIR)/activity-full,$(BUILD_DIR)/activity-bin/Vwci_tb,$(TOP_SIM_ARGS),$(BUILD_DIR)/activity-full/program.txt,$(ACTIVITY_FULL_LIMIT))

# the same workload with the acoustic output on
$(eval $(call TOP_PROGRAM,activity-full-aco,large))

$(BUILD_DIR)/activity-full-aco/sim.status: $(BUILD_DIR)/activity-bin/Vwci_tb $(BUILD_DIR)/activity-full-aco/program.txt
	$(call sim_run,$(BUILD_DIR)/activity-full-aco,$(BUILD_DIR)/activity-bin/Vwci_tb,$(TOP_SIM_ARGS),$(BUILD_DIR)/activity-full-aco/program.txt,$(ACTIVITY_FULL_LIMIT))

# both binaries at once, and every program
.PHONY: top-builds top-runs
top-builds: $(BUILD_DIR)/top-large/Vwci_tb $(BUILD_DIR)/top-small/Vwci_tb \
	$(foreach name,$(TOP_NAMES),$(BUILD_DIR)/$(name)/program.txt)

top-runs:
	@$(MAKE) --no-print-directory -j $(JOBS) top-builds
	@$(MAKE) --no-print-directory -j $(JOBS) $(TOP_RUNS)
