# Layout of one unit on ASAP7, from the unit's synthesized netlist. The make
# rule sets BZ_UNIT (the top module) and BZ_NETLIST.

BZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(BZ_ROOT)/syn/macros.mk

export PLATFORM = asap7
export DESIGN_NAME = $(BZ_UNIT)
export DESIGN_NICKNAME = $(BZ_UNIT)
export SYNTH_NETLIST_FILES = $(BZ_NETLIST)
export SDC_FILE = $(BZ_ROOT)/syn/bz.sdc

# Corners: slow for setup, fast for hold
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(BZ_MACRO_LEFS)
export ADDITIONAL_LIBS = $(BZ_MACRO_LIBS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Repair at both corners, with a little hold margin for the fast one
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0

# Per-corner slacks and routing completeness for the check script
export POST_FINAL_REPORT_TCL = $(BZ_ROOT)/syn/pnr/report.tcl
