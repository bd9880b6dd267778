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
export ADDITIONAL_LEFS = $(BZ_PNR_MACRO_LEFS)
export ADDITIONAL_LIBS = $(BZ_MACRO_LIBS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# The solver parts pass wide buses through their ports (21,000 pins on a
# column, 4,900 on sol_io), so their dies are sized by the pin count, about
# ten pins a micron of edge.
ifneq ($(filter bz_sol_col%,$(BZ_UNIT)),)
export DIE_AREA = 0 0 560 560
export CORE_AREA = 5 5 555 555
else ifeq ($(BZ_UNIT),bz_sol_front)
export DIE_AREA = 0 0 300 300
export CORE_AREA = 5 5 295 295
else ifeq ($(BZ_UNIT),bz_sol_io)
export DIE_AREA = 0 0 130 130
export CORE_AREA = 5 5 125 125
else ifneq ($(filter bz_seq bz_xform bz_xf_idft bz_xf_dft,$(BZ_UNIT)),)
# The register files have their 210 pins on one edge, on M4 at three tracks'
# pitch. With a 2 um halo the placer packed them two microns apart and the
# router left 1,434 to 1,918 spacing violations on M4 at those edges. A 10 um
# halo alone was narrowed again during macro placement (gaps of 0.3 um, 1,900
# violations), so these units take the halo in full on every side. The make
# rule adds the router's own options for that (BZ_MACRO_PLACE_OPTS).
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 10 10
export MACRO_ROWS_HALO_X = 4
export RTLMP_ARGS = -halo_width 10 -halo_height 10 -target_util $(PLACE_DENSITY) $(BZ_MACRO_PLACE_OPTS)
else
export CORE_UTILIZATION = 45
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 2 2

# Repair at both corners. The hold margin covers the step from estimated to
# routed parasitics: repaired to 10 ps, the solver front end routed at -1 ps.
# The estimator's IDFT phase (4.5 ps) and the address of its output RAM
# macros (4.4 ps, against their 50 ps hold time) routed short of hold at BC
# with the common margin, so both are repaired with a larger one. The DFT
# phase takes it as well, because its delay lines write register files with
# the same 50 ps hold time on their pins. Hold repair keeps the flow's cap on
# buffers, because port paths no longer need hundreds of picoseconds of
# buffers once the ports are timed against the unit's tree.
ifneq ($(filter bz_ce_idft bz_ce_dft,$(BZ_UNIT)),)
export HOLD_SLACK_MARGIN ?= 45
endif
ifeq ($(BZ_UNIT),bz_ce_out)
export HOLD_SLACK_MARGIN ?= 45
endif
# The precoder's loader routed 8.0 ps short of hold at BC on the data pins of
# its H plane macros (the same 50 ps hold time) with the common margin
ifeq ($(BZ_UNIT),bz_pc_load)
export HOLD_SLACK_MARGIN ?= 45
endif
export HOLD_SLACK_MARGIN ?= 25
export SETUP_SLACK_MARGIN ?= 0

# With 50 ps of hold uncertainty nearly every register of the distributed
# normalize path needs a hold buffer (18,494 of its 18,571), more than the
# flow's cap of 20 % of the cells. Its repair after the tree, and that of the
# channel unit, which holds the same path, may add twice as many.
ifneq ($(filter bz_chan bz_chan_dnorm,$(BZ_UNIT)),)
export BZ_HOLD_BUFFER_PERCENT = 40
endif
# Nearly every register of the combiner needs hold buffers, its 8,320 bits
# of skew FIFO among them, and its repair after the tree adds more than 40 %
# of the cells (26,375 buffers), so it may add up to 80 %.
ifeq ($(BZ_UNIT),bz_comb)
export BZ_HOLD_BUFFER_PERCENT = 80
endif

# The estimator's IDFT and DFT units hold eight transform lanes. Their delay
# lines of 16 words and more are register files, but the shorter lines and
# the pipeline are flops that nearly all need a hold buffer, and the larger
# hold margin of both units adds to that (98,847 and 96,375 buffers), so their
# repair may add up to 60 % of the cells.
ifneq ($(filter bz_ce_idft bz_ce_dft,$(BZ_UNIT)),)
export BZ_HOLD_BUFFER_PERCENT = 60
endif

# The port clock takes the unit's own tree once it is built, so the repair
# after the tree runs in the hook, after that step, rather than before it
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(BZ_ROOT)/syn/pnr/port_clock.tcl

# Per-corner slacks and routing completeness for the check script
export POST_FINAL_REPORT_TCL = $(BZ_ROOT)/syn/pnr/report.tcl
