GL_BUILD ?= large
GL_TEST_large := e2e-hop16
GL_TEST_small := e2e-small
GL_TEST := $(GL_TEST_$(GL_BUILD))
GL_LIMIT := $(call top_limit,$(filter $(GL_TEST):%,$(TOP_LIST)))
GL_MICS_large := 2
GL_MICS_small := 1

# Both runs start from zero state, so the datapath registers that are not reset start equal in both.
GL_SIM_ARGS := +verilator+rand+reset+0 +verilator+error+limit+200

# the cell models, the netlist testbench and the reset check belong to the build, the runs to the test
GL_BUILD_DIR := $(BUILD_DIR)/gl-$(GL_BUILD)
GL_DIR := $(GL_BUILD_DIR)-$(GL_TEST)
GL_NETLIST ?= $(SYN_WORK)/results/ihp-sg13g2/wci_top_$(GL_BUILD)/base/1_2_yosys.v
GL_CELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GL_PACKAGES := rtl/pkg/wci_cfg_pkg_$(GL_BUILD).sv rtl/pkg/wci_pkg.sv
GL_VERILATOR := verilator --binary --timing --assert -j $(JOBS) --output-split-cfuncs 2000 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 -Irtl/include -Irtl/pkg

.PHONY: gl-test gl-reset

# the netlist follows the RTL, as the RTL reference run does
$(GL_NETLIST): $(TOP_RTL_SOURCES) syn/config.mk syn/constraint.sdc
	TMPDIR=/tmp $(MAKE) --no-print-directory synth SYN_BUILD=$(GL_BUILD) SYN_WORK=$(SYN_WORK)

$(GL_DIR)/program.txt: $(TOP_MODEL_SOURCES)
	@rm -rf $(GL_DIR)/stimulus && mkdir -p $(GL_DIR)/stimulus
	$(TOP_GEN) $(GL_TEST) $(GL_BUILD) $(GL_DIR)/stimulus
	cp $(GL_DIR)/stimulus/program.txt $@

# cell models from the Liberty file, the clock gate from dv/gl
$(GL_BUILD_DIR)/cells.v:
	@mkdir -p $(dir $@)
	TMPDIR=/tmp yosys -q -p "read_liberty -ignore_miss_func $(GL_CELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib; \
		write_verilog -noattr $@"

$(GL_BUILD_DIR)/gate/Vwci_tb: $(GL_NETLIST) $(GL_BUILD_DIR)/cells.v dv/gl/sg13g2_lgcp_1.sv $(TOP_TB_SOURCES) $(MACRO_MODELS)
	$(call tb_build,$(GL_VERILATOR) -DWCI_GATE_LEVEL,$(GL_PACKAGES) $(GL_BUILD_DIR)/cells.v dv/gl/sg13g2_lgcp_1.sv $(GL_NETLIST))

# the RTL run of the same program gives the reference trace and the electrode faults
$(GL_DIR)/rtl/sim.status: $(BUILD_DIR)/top-$(GL_BUILD)/Vwci_tb $(GL_DIR)/program.txt
	$(call sim_run,$(GL_DIR)/rtl,$(BUILD_DIR)/top-$(GL_BUILD)/Vwci_tb,$(GL_SIM_ARGS),$(GL_DIR)/program.txt,$(GL_LIMIT),coverage trace,empty)

$(GL_DIR)/gate/sim.status: $(GL_BUILD_DIR)/gate/Vwci_tb $(GL_DIR)/rtl/sim.status
	$(call sim_run,$(GL_DIR)/gate,$(GL_BUILD_DIR)/gate/Vwci_tb,$(GL_SIM_ARGS) +fault_log=$(GL_DIR)/rtl/monitor.log,$(GL_DIR)/program.txt,$(GL_LIMIT),trace,empty)

gl-test: $(GL_DIR)/rtl/sim.status $(GL_DIR)/gate/sim.status
	@test -n "$(GL_TEST)" || { echo "no gate-level test for build $(GL_BUILD)"; exit 1; }
	@echo "$(GL_TEST) on the $(GL_BUILD) netlist $(GL_NETLIST)"
	@grep -E "^(ERROR|implant|apb|PASS|FAIL)" $(GL_DIR)/rtl/sim.log | tail -n 8
	@test "`cat $(GL_DIR)/rtl/sim.status`" = 0 || { echo "FAIL RTL reference run"; exit 1; }
	@grep -E "^(ERROR|implant|apb|PASS|FAIL)" $(GL_DIR)/gate/sim.log | tail -n 8
	@test "`cat $(GL_DIR)/gate/sim.status`" = 0 || { echo "FAIL gate-level run"; exit 1; }
	@expected=`awk '$$2 == "FAULT" { changes++; if ($$3 !~ /^0+$$/) set++ } \
		END { printf "fault replay: %d changes, %d with a fault set", changes, set }' $(GL_DIR)/rtl/monitor.log` && \
		replayed=`grep "^fault replay:" $(GL_DIR)/gate/sim.log` && echo "$$replayed" && \
		test "$$replayed" = "$$expected" || { echo "FAIL RTL run logged $${expected#fault replay: }"; exit 1; }
	$(TOP_COMPARE) $(GL_DIR)/rtl/trace.txt $(GL_DIR)/gate/trace.txt

# netlist from unknown state in Icarus, with the cell models of the PDK
$(GL_BUILD_DIR)/reset/sim.vvp: $(GL_NETLIST) dv/gl/wci_gl_reset_tb.sv $(MACRO_MODELS)
	@mkdir -p $(dir $@)
	iverilog -g2012 -gno-specify -o $@ -s wci_gl_reset_tb \
		-Pwci_gl_reset_tb.MICS=$(GL_MICS_$(GL_BUILD)) -Pwci_gl_reset_tb.SMALL=$(if $(filter small,$(GL_BUILD)),1,0) \
		$(GL_CELL_DIR)/verilog/sg13g2_udp.v $(GL_CELL_DIR)/verilog/sg13g2_stdcell.v $(MACRO_MODELS) \
		$(GL_NETLIST) dv/gl/wci_gl_reset_tb.sv > $(dir $@)build.log 2>&1 || (tail -n 40 $(dir $@)build.log; exit 1)

gl-reset: $(GL_BUILD_DIR)/reset/sim.vvp
	vvp -n $< > $(GL_BUILD_DIR)/reset/sim.log 2>&1; status=$$?; cat $(GL_BUILD_DIR)/reset/sim.log; \
		test $$status = 0 && grep -q "^PASS reset check" $(GL_BUILD_DIR)/reset/sim.log
