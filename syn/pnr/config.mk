PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_DIR := $(PNR_ROOT)/syn/pnr

export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(shell sed -e 's/\#.*//' $(PNR_ROOT)/rtl/dj_ldpc.f)) \
  $(PNR_DIR)/dj_pnr_pkg.sv
export SDC_FILE = $(PNR_DIR)/dj_unit.sdc

# a reduced build names its CFG in dj_pnr_pkg
export PNR_CFG
ifneq ($(PNR_CFG),)
export VERILOG_TOP_PARAMS = CFG dj_pnr_pkg::$(PNR_CFG)
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Synthesis leaves a buffer on most pass-through wires, so that buffers are 47,226 of the
# 87,046 cells of the 10-lane partition. Every buffer is removed before placement, and
# repair buffers only the nets that need it.
export REMOVE_ABC_BUFFERS = 1

# SRAM macros the RAM wrappers can instantiate
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(shell sed -e 's/\#.*//' $(PNR_ROOT)/syn/sram_macros.txt)
ifeq ($(strip $(SRAM_MACROS)),)
$(error no SRAM macros in $(PNR_ROOT)/syn/sram_macros.txt)
endif

export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export CORNERS = slow fast

# floorplan and power
export CORE_UTILIZATION = 35
# Most of the area of dj_codetab_ram, dj_llrin and dj_out is SRAM macros (28, 12 and 12 at the
# laid-out sizes), which cannot be spread like cells, so these cores are sized to the macros
# with their halos and the edge channel.
ifeq ($(PNR_UNIT),dj_codetab_ram)
export CORE_UTILIZATION = 50
endif
# dj_llrin is filled to 40%, because its short macros double in area with their halos.
ifeq ($(PNR_UNIT),dj_llrin)
export CORE_UTILIZATION = 40
endif
# dj_out failed global routing with congestion at 40% around its macro field, so it gets
# more room for the routes between its 12 macros and the pins of its 320-bit hard-decision port.
ifeq ($(PNR_UNIT),dj_out)
export CORE_UTILIZATION = 30
endif
# The core ring takes 16.5 um outside the core. The platform margin of 17.5 um leaves the
# ring's via stacks within spacing of the Metal3 pins at the die edge, so the margin is widened.
export CORE_MARGIN = 25
export PLACE_DENSITY = 0.60
# denser placement between the dj_codetab_ram macros
ifeq ($(PNR_UNIT),dj_codetab_ram)
export PLACE_DENSITY = 0.62
endif
# The cells of dj_codetab_ram are its RAM registers and the ties of the macro inputs, all
# drawn to macro pins across a die sized to 28 macros. With routability-driven placement the
# overflow swung between 0.50 and 0.60 for over 5,000 iterations without converging, so this
# unit is placed for wire length and timing only.
ifeq ($(PNR_UNIT),dj_codetab_ram)
export GPL_ROUTABILITY_DRIVEN = 0
endif
export PDN_TCL = $(PNR_DIR)/pdn.tcl

# The exchange units carry more pins than every second track of the die edges can take
# (6,347 on the 24-lane dj_mexch), so pins may sit on every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# These units have a pin on nearly every track of their edges, and the router left Metal
# spacing violations between the clock net and the data pins beside the clock pin, so the clock
# pin is placed first with no other pin within 5 um of it.
ifneq ($(filter dj_sched dj_synd dj_jobq dj_mexch dj_regs dj_enc,$(PNR_UNIT)),)
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)/pins.tcl
endif
# The dj_out and dj_llrin macros are placed in two columns along the side edges, so the
# side pins are kept off the spans in front of the macro pairs.
ifneq ($(filter dj_out dj_llrin,$(PNR_UNIT)),)
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)/pins.tcl
endif
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macros.tcl
export MACRO_PLACE_HALO = 30 30

# repair
# dj_out keeps the shared hold margin, since 0.4 ns reaches the buffer limit after clock tree
# synthesis
export HOLD_SLACK_MARGIN = 0.2
# Every dj_jobq queue entry holds its value through a multiplexer loop that needs a hold buffer
# of its own, and repair to 0.2 ns stops at the buffer limit (README, section Known issues).
ifeq ($(PNR_UNIT),dj_jobq)
export HOLD_SLACK_MARGIN = 0.1
endif
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100
# half the slew and capacitance limits for the gearbox nets of dj_llrin, which detour around
# its macro pairs (microarchitecture, section Layout)
ifeq ($(PNR_UNIT),dj_llrin)
export SLEW_MARGIN = 50
export CAP_MARGIN = 50
endif
export PRE_CTS_TCL = $(PNR_DIR)/reset.tcl
# macro pairs within 300 um shorten the wire from each leaf buffer of dj_codetab_ram
ifeq ($(PNR_UNIT),dj_codetab_ram)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
  -macro_clustering_max_diameter 300
endif
export POST_CTS_TCL = $(PNR_DIR)/latency.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corners.tcl
