# usage: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk PNR_UNIT=NAME PNR_TOP=MODULE
# PNR_PARAMS gives top parameter overrides as NAME=VALUE, separated by spaces
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_FILELIST ?= $(PNR_ROOT)/rtl/pnf_ring.f
PNR_TOP ?= $(PNR_UNIT)

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(shell grep -v '^ *\(\#\|//\|$$\)' $(PNR_FILELIST)))
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS))
export SDC_FILE = $(PNR_ROOT)/syn/pnr/pnf_pnr.sdc
export ABC_CLOCK_PERIOD_IN_PS = 3125

# front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.2
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
