# Place-and-route settings of scv_top and its units on ASAP7

SCV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
include $(SCV_ROOT)/syn/ram_macros.mk

# Design
# A unit is laid out through the flat-port wrapper that syn/unit_wrapper.py writes into the unit's
# layout folder. ADC_PAR is 128 for the full build and 16 for the reduced one. The flow starts from
# the synthesized netlist, so the sources below only name what it was built from.
export PLATFORM = asap7
export DESIGN_NAME ?= scv_top
export DESIGN_NICKNAME ?= scv
export ADC_PAR ?= 128
export VERILOG_DEFINES = -D SCV_ADC_PAR=$(ADC_PAR)

# The flow exports every variable, so the list reader is kept out of the environment. It also
# expands every variable once with no argument, which the reader must pass over.
unexport scv_files
scv_files = $(if $(1),$(foreach word,$(shell sed -e '/^+/d' -e 's/^-f //' $(SCV_ROOT)/$(1)),\
	$(if $(filter %.f,$(word)),$(call scv_files,$(word)),$(SCV_ROOT)/$(word))))

ifeq ($(DESIGN_NAME),scv_top)
export VERILOG_FILES := $(call scv_files,rtl/scv_full.f)
else
SCV_UNIT = $(patsubst scv_%_syn,%,$(DESIGN_NAME))
SCV_BUILD = $(if $(filter 128,$(ADC_PAR)),full,reduced)
export VERILOG_FILES := $(call scv_files,rtl/common/common.f) \
	$(call scv_files,rtl/$(SCV_UNIT)/$(SCV_UNIT).f) \
	$(SCV_ROOT)/build/pnr/$(SCV_UNIT)_$(SCV_BUILD)/src/$(DESIGN_NAME).sv
endif

export SDC_FILE = $(SCV_ROOT)/syn/scv.sdc

# Corners
# Setup is signed off at the slow corner and hold at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export SYNTH_MEMORY_MAX_BITS = 4096
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
# A unit built alone carries its interfaces as pins, thousands of them, so pins take every track
# on two layers each way.
export IO_PLACER_H ?= M4 M6
export IO_PLACER_V ?= M5 M7
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60
export NUM_CORES ?= $(shell nproc)

# Reset timing
# The reset ports fan out to every register of their domain and stay unbuffered until the resizer
# after global placement, so floorplan repair and timing-driven placement time data paths only.
export PRE_FLOORPLAN_TCL = $(SCV_ROOT)/syn/untime_resets.tcl
export POST_FLOORPLAN_TCL = $(SCV_ROOT)/syn/time_resets.tcl
export PRE_GLOBAL_PLACE_TCL = $(SCV_ROOT)/syn/untime_resets.tcl
export POST_GLOBAL_PLACE_TCL = $(SCV_ROOT)/syn/time_resets.tcl

# Slew margin
# Extracted wires after detailed routing load more than the global-route estimate. With a repair
# margin of 20% the frame unit still ended with 39 pins up to 9% over the 320 ps limit, so design
# rules are repaired with 40% of margin, and once more after timing repair.
export SLEW_MARGIN = 40
export CAP_MARGIN = 40
export POST_GLOBAL_ROUTE_TCL = $(SCV_ROOT)/syn/repair_slew.tcl

# The frame unit is the most congested. At 40% of margin its extra buffers overflowed global
# routing, so it keeps 10%.
ifeq ($(SCV_UNIT),frame_pilot)
export SLEW_MARGIN = 10
export CAP_MARGIN = 10
endif

# Hold margin
# The second design-rule repair left the frame unit 11 ps short of hold at the fast corner, so
# hold repair aims 25 ps past zero.
export HOLD_SLACK_MARGIN = 25

# Sign-off figures per corner, read by syn/check_reports.py
export POST_FINAL_REPORT_TCL = $(SCV_ROOT)/syn/signoff_report.tcl
