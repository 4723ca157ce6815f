# usage: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk PNR_UNIT=NAME PNR_TOP=MODULE
# PNR_FILELIST names the build's file list, PNR_PARAMS gives top parameter overrides as
# NAME=VALUE, separated by spaces, and PNR_UTILIZATION the core utilization in percent
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_FILELIST ?= $(PNR_ROOT)/rtl/pnf_ring.f
PNR_TOP ?= $(PNR_UNIT)
PNR_UTILIZATION ?= 40

files_of = $(addprefix $(PNR_ROOT)/,$(shell grep -v '^ *\(\#\|//\|$$\)' $(1)))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

export VERILOG_FILES = $(call files_of,$(PNR_FILELIST)) $(call files_of,$(PNR_ROOT)/syn/macros/pnf_ram_macros.f)
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS))
export SDC_FILE = $(PNR_ROOT)/syn/pnr/pnf_pnr.sdc
export ABC_CLOCK_PERIOD_IN_PS = 3125

# front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# rams above 4,096 bits become macros
export VERILOG_DEFINES = -D PNF_RAM_MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# Pins are one track apart instead of two, because the scheduler's parts carry thousands of
# port bits for their few thousand cells.
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export PLACE_DENSITY_LB_ADDON = 0.2
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# the clock root is routed with double spacing, so no pin lies within two tracks of the clock pin
export PRE_GLOBAL_PLACE_TCL = $(PNR_ROOT)/syn/pnr/clock_pin.tcl

# per-unit settings, read last so that they override the defaults above
-include $(PNR_ROOT)/syn/pnr/$(PNR_UNIT).mk
