BIL_TB_SOURCES := dv/tb/wci_tb_pkg.sv dv/tb/wci_tb_pdm.sv dv/tb/wci_tb_tdm.sv dv/tb/wci_tb_apb.sv \
	dv/tb/wci_tb_bt.sv dv/unit/bil/wci_bil_logger.sv dv/tb/wci_tb_implant.sv dv/tb/wci_tb_monitor.sv dv/tb/wci_tb_rcv.sv \
	dv/tb/wci_tb_trace.sv dv/tb/wci_tb.sv dv/tb/bil/wci_tb_bil_radio.sv dv/tb/bil/wci_tb_bil.sv \
	dv/formal/wci_link_sva.sv dv/formal/wci_arb_sva.sv
BIL_GEN := python3 dv/tests/cases/gen_bil.py
BIL_GEN_SOURCES := dv/tests/cases/gen_bil.py dv/tests/cases/gen_top.py dv/model/wci_model.py \
	dv/model/wci_regs.py
BIL_BENCH_CHECK := python3 dv/tb/bil/check_bench.py
BIL_PAIR_CHECK := python3 dv/model/check_bil.py
BIL_SIM_ARGS := $(SIM_ARGS) +verilator+error+limit+200 +verilator+seed+1

# test name, build, limit of simulated time in ms
BIL_LIST := \
	lock-hop4:large:40 \
	lock-hop32-10ppm:large:54 \
	hold-offset0:large:40 \
	hold-offset-20ppm:small:32 \
	holdover:large:45 \
	holdover-100ppm:large:55 \
	holdover-at-lock:large:55 \
	holdover-long-hop32-15ppm:large:64 \
	overlap-lock:large:30 \
	overlap-lock-100ppm:large:45 \
	bit-errors:large:40 \
	hop-one-side:large:45 \
	role-conflict:large:30 \
	hop-both:large:45 \
	hop-both-coarse-10ppm:large:38 \
	reset-leader-near:large:54 \
	reset-follower-near:large:46 \
	sleep-one-side:large:55 \
	latency-25ppm:large:90 \
	activity-25ppm:large:95

# outside make test, on a binary without coverage: the acquisitions of up to 300 ms, and the cases that
# wait for a lock at 30 to 100 ppm or after a wide step, whose shorter scenes run in make test
BIL_FULL_LIST := \
	lock-full-hop4:large:330 \
	lock-full-hop32:large:330 \
	slew-loss-hop32:large:330 \
	lock-hop32:large:90 \
	hold-offset:small:85 \
	holdover-long-hop32:large:110 \
	hop-both-coarse:large:110 \
	latency:large:150 \
	activity:large:185 \
	reset-leader:large:80 \
	reset-follower:large:75

BIL_NAMES := $(foreach entry,$(BIL_LIST),$(call top_name,$(entry)))
BIL_FULL_NAMES := $(foreach entry,$(BIL_FULL_LIST),$(call top_name,$(entry)))
BIL_FULL_VERILATOR := $(filter-out --coverage-line --coverage-user,$(VERILATOR_TB))

# binary, Verilator command and file list
define bil_build
@mkdir -p $(dir $@)
$(1) -f $(2) $(MACRO_MODELS) $(BIL_TB_SOURCES) --top-module wci_tb_bil --timescale 1ns/1fs \
	-Mdir $(dir $@) -o Vwci_tb_bil > $(dir $@)/build.log 2>&1 || (tail -n 40 $(dir $@)/build.log; exit 1)
endef

$(BUILD_DIR)/bil-top-%/Vwci_tb_bil: $(BIL_TB_SOURCES) $(TOP_RTL_SOURCES) $(MACRO_MODELS)
	$(call bil_build,$(VERILATOR_TB),$(TOP_FLIST_$*))

$(BUILD_DIR)/bil-full-top-%/Vwci_tb_bil: $(BIL_TB_SOURCES) $(TOP_RTL_SOURCES) $(MACRO_MODELS)
	$(call bil_build,$(BIL_FULL_VERILATOR),$(TOP_FLIST_$*))

# test name, build, time limit, binary folder, extra plusargs
define BIL_RUN
$(BUILD_DIR)/bil-$(1)/test.json: $(BIL_GEN_SOURCES)
	@rm -rf $(BUILD_DIR)/bil-$(1) && mkdir -p $(BUILD_DIR)/bil-$(1)
	@$(BIL_GEN) bil-$(1) $(BUILD_DIR)/bil-$(1)

$(BUILD_DIR)/bil-$(1)/sim.status: $(BUILD_DIR)/$(4)-$(2)/Vwci_tb_bil $(BUILD_DIR)/bil-$(1)/test.json
	@rm -f $(addprefix $(BUILD_DIR)/bil-$(1)/,sim.log a.bil.log b.bil.log a.link.log b.link.log radio.log coverage.dat)
	@$(BUILD_DIR)/$(4)-$(2)/Vwci_tb_bil $(BIL_SIM_ARGS) $(5) +logdir=$(BUILD_DIR)/bil-$(1) \
		+program_a=$(BUILD_DIR)/bil-$(1)/a.program.txt +program_b=$(BUILD_DIR)/bil-$(1)/b.program.txt \
		+bil_log_a=$(BUILD_DIR)/bil-$(1)/a.bil.log +bil_log_b=$(BUILD_DIR)/bil-$(1)/b.bil.log \
		+radio=$(BUILD_DIR)/bil-$(1)/radio.txt +max_ms=$(3) > $(BUILD_DIR)/bil-$(1)/sim.log 2>&1; \
	echo $$$$? > $$@

# every check runs, and the test fails if any of them fails
.PHONY: test-bil-$(1)
test-bil-$(1): $(BUILD_DIR)/bil-$(1)/sim.status
	@tail -n 12 $(BUILD_DIR)/bil-$(1)/sim.log
	@bench=0; pair=0; \
	$(BIL_BENCH_CHECK) $(BUILD_DIR)/bil-$(1) `cat $(BUILD_DIR)/bil-$(1)/sim.status` || bench=1; \
	$(BIL_PAIR_CHECK) --pair $(BUILD_DIR)/bil-$(1) || pair=1; \
	test $$$$bench = 0 -a $$$$pair = 0
endef

$(foreach entry,$(BIL_LIST),$(eval $(call BIL_RUN,$(call top_name,$(entry)),$(call top_build,$(entry)),$(call top_limit,$(entry)),bil-top,+verilator+coverage+file+$(BUILD_DIR)/bil-$(call top_name,$(entry))/coverage.dat)))
$(foreach entry,$(BIL_FULL_LIST),$(eval $(call BIL_RUN,$(call top_name,$(entry)),$(call top_build,$(entry)),$(call top_limit,$(entry)),bil-full-top,)))

TESTS += $(addprefix test-bil-,$(BIL_NAMES))
$(foreach name,$(BIL_NAMES),$(eval $(BUILD_DIR)/results/test-bil-$(name).status: $(BUILD_DIR)/bil-$(name)/sim.status))

coverage: COVERAGE_RUNS += $(foreach name,$(BIL_NAMES),test-bil-$(name):bil-$(name)/coverage.dat)

.PHONY: bil-full
bil-full: $(addprefix test-bil-,$(BIL_FULL_NAMES))
