WCI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
WCI_BUILD ?= large

export DESIGN_NAME ?= wci_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(WCI_BUILD)
export PLATFORM = ihp-sg13g2

# sources from the build file list, nested lists expanded
WCI_LIST := $(shell awk -v root=$(WCI_ROOT) ' \
  function expand(name,  line) { \
    while ((getline line < name) > 0) { \
      if (line ~ /^-f /) { sub(/^-f +/, "", line); expand(root "/" line) } \
      else if (line !~ /^[ \t]*(\/\/|$$)/) print line \
    } \
    close(name) \
  } \
  BEGIN { expand(root "/rtl/wci_$(WCI_BUILD).f") }')

export VERILOG_FILES = $(addprefix $(WCI_ROOT)/,$(filter %.sv %.v,$(WCI_LIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(WCI_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(WCI_LIST))))
export VERILOG_DEFINES = -D SYNTHESIS -D WCI_SG13G2
export SDC_FILE = $(WCI_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# unit boundaries are kept, so that area and flops can be reported per unit. The slang
# frontend names every module after its instance path.
WCI_UNITS = ctl pdm fe fft env feat tree arb sel map stim link bil
ifeq ($(DESIGN_NAME),wci_top)
export SYNTH_KEEP_MODULES = $(foreach unit,$(WCI_UNITS),wci_$(unit)$$wci_top.u_$(unit))
ifeq ($(WCI_BUILD),large)
export SYNTH_KEEP_MODULES += wci_aco$$wci_top.g_aco.u_aco
endif
endif

# sram macros
WCI_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
WCI_SRAMS = RM_IHPSG13_1P_256x16_c2_bm_bist RM_IHPSG13_1P_256x48_c2_bm_bist \
	RM_IHPSG13_1P_512x32_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach m,$(WCI_SRAMS),$(WCI_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(WCI_SRAMS),$(WCI_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(WCI_SRAMS),$(WCI_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(WCI_SRAMS),$(WCI_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(WCI_SRAMS),$(WCI_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

export CORNERS = slow fast

# floorplan
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL = $(WCI_ROOT)/syn/pdn.tcl

# routing tracks on the pitches of the technology LEF. The platform's track script puts the vertical
# Metal2 tracks on 0.42 um, off the 0.48 um site grid of the cell pins, and the horizontal Metal1 and
# Metal3 tracks on 0.48 um, off the 0.42 um grid of the rows.
export MAKE_TRACKS = $(WCI_ROOT)/syn/make_tracks.tcl

# reset nets are buffered only at placement
export PRE_FLOORPLAN_TCL = $(WCI_ROOT)/syn/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(WCI_ROOT)/syn/floorplan_post.tcl

# The incremental global route after diode insertion fails on wci_fft (GRT-0183, heap underflow in
# the maze router), so its antennas are repaired after detailed routing only.
ifeq ($(DESIGN_NAME),wci_fft)
export SKIP_ANTENNA_REPAIR = 1
endif

# timing repair
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# decap cells break rule M1.b of the sign-off deck
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

export NUM_CORES ?= $(shell nproc)
export TMPDIR = /tmp
