# DESIGN
# PNR_UNIT, PNR_TOP and SYNTH_NETLIST_FILES come from the make call.
PNR_HOME := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(abspath $(PNR_HOME)../syn/kpf_framer.sdc)

# CORNERS
# The slow corner sets the libraries of the steps that take one. Setup and
# hold are repaired and checked at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# Most units are sized by utilization. A unit with several RAM macros gets a
# square die tall enough for two columns of them (four rows of 35.6 um in the
# lane deskew, five in the instance alignment). The synchronizer has three
# flops, too few for the power grid of the platform, so it also gets a fixed
# die.
DIE_SIZE_lane_deskew = 150
DIE_SIZE_inst_align = 185
DIE_SIZE_reset_sync = 20
DIE_SIZE := $(DIE_SIZE_$(PNR_UNIT))
ifneq ($(DIE_SIZE),)
export DIE_AREA = 0 0 $(DIE_SIZE) $(DIE_SIZE)
CORE_SIZE := $(shell expr $(DIE_SIZE) - 2)
export CORE_AREA = 2 2 $(CORE_SIZE) $(CORE_SIZE)
else
export CORE_UTILIZATION = $(or $(UTILIZATION_$(PNR_UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY = 0.60

# RAM MACRO PLACEMENT
export MACRO_PLACEMENT_TCL = $(abspath $(PNR_HOME)macros.tcl)

# PINS
# The deinterleave has 2,404 ports and the decoder port 8,498, more than one
# layer each way holds at two tracks apart around a die sized by its cells.
# Pins go on two layers each way, one track apart, and the decoder port gets
# a die with more edge.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
UTILIZATION_dec_port = 25

# HOOKS
export POST_CTS_TCL = $(abspath $(PNR_HOME)hold.tcl)

# CHECKS
# Per-corner slack, cell counts, DRC and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_HOME)signoff.tcl)
