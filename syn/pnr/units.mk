# Units laid out one at a time from syn/pnr/config.mk. A unit is named after
# its top module without the bz_ prefix. The solver (about 720,000 cells) is
# laid out by its parts, because the flow does not finish it whole on this
# machine: the front end, each LDL column, the back end, and the input stage,
# delay lines and output stage around them (sol_io). The columns hold
# different logic, since a column scales the part of L below its pivot and
# sums the gamma terms of the columns before it, so every column has its own
# layout. Column 0 is sol_col, and columns 1 to 7 are laid out in wrappers
# (syn/pnr/parts) that set COL.
# The transform engine is laid out whole, with its input buffer and output
# registers. Its IDFT and DFT pipelines can also be laid out on their own,
# each in a wrapper (syn/pnr/parts) that ties the ports as bz_xform does. The
# distributed build instantiates the normalize path on its own, with one more
# accumulator bit (chan_dnorm).

PNR_UNITS ?= ctrl chan mf seq sol_front $(SOL_COL_PNR_UNITS) sol_back sol_io xform demap comb chan_dnorm \
	$(CE_PNR_UNITS) $(PC_PNR_UNITS)
PNR_PARTS := solver xf_idft xf_dft

# The solver's columns, 0 to 7
SOL_COL_PNR_UNITS := sol_col sol_col1 sol_col2 sol_col3 sol_col4 sol_col5 sol_col6 sol_col7

# The channel estimator's units, named ce_UNIT after bz_ce_UNIT, read the
# estimator's own source list
CE_PNR_UNITS := ce_ctrl ce_in ce_idft ce_noise ce_dft ce_out

# The precoder's units, named pc_UNIT after bz_pc_UNIT, read the precoder's
# own source list
PC_PNR_UNITS := pc_ctrl pc_load pc_inv pc_pow pc_sym pc_ant

# Folder of each unit's sources, where it differs from the name
pnr_dir_sol_front := solver
pnr_dir_sol_col := solver
pnr_dir_sol_col1 := solver
pnr_dir_sol_col2 := solver
pnr_dir_sol_col3 := solver
pnr_dir_sol_col4 := solver
pnr_dir_sol_col5 := solver
pnr_dir_sol_col6 := solver
pnr_dir_sol_col7 := solver
pnr_dir_sol_back := solver
pnr_dir_sol_io := solver
pnr_dir_xf_idft := xform
pnr_dir_xf_dft := xform
pnr_dir_chan_dnorm := chan
pnr_dir = $(or $(pnr_dir_$(1)),$(1))

# Wrapper of a part, where the part is not a module of the RTL
pnr_wrapper = $(wildcard syn/pnr/parts/bz_$(1).v)

# Source list of a unit: shared blocks, then the unit's own files
pnr_sources = $(if $(filter ce_%,$(1)),-f syn/estimator_syn.f,$(if $(filter pc_%,$(1)),-f syn/precoder_syn.f,$(call pnr_sources_detector,$(1))))

define pnr_sources_detector
+incdir+rtl/include
+incdir+rtl/common
rtl/common/bz_rst_sync.v
rtl/common/bz_ram_sp.v
rtl/common/bz_ram_dp.v
rtl/common/bz_fifo.v
rtl/common/bz_recip_table.v
rtl/common/bz_recip.v
rtl/common/bz_mul.v
rtl/common/bz_cmul.v
-f rtl/$(call pnr_dir,$(1))/files.f
$(call pnr_wrapper,$(1))
endef

PNR_DIR = $(BUILD)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_CHECK := scripts/pnr_check.py

# Corner libraries of the sign-off report, as the flow reads them
PNR_WC_LIBS = $(ASAP7_SS_LIBS) $(BZ_MACRO_LIBS)
PNR_BC_LIBS = $(subst _SS_,_FF_,$(ASAP7_SS_LIBS)) $(BZ_MACRO_LIBS)

# Time left for the wire of every connection between two laid-out units, from
# the delays on either side of the port, each measured from its own
# register's clock. A missing report or port, a connection touching logic
# without a layout, or a path through a unit from port to port fails the check.
BUDGET_WIRE_PS ?= 150
BUDGET_TOPS := rtl/top/bz_central_top.v rtl/top/bz_distributed_top.v rtl/ce/bz_ce_top.v rtl/pc/bz_pc_top.v

.PHONY: budget-check
budget-check:
	$(PYTHON) scripts/budget_check.py --tops $(BUDGET_TOPS) --reports $(PNR_DIR) \
	  --wire-ps $(BUDGET_WIRE_PS) --out $(PNR_DIR)/budget.txt

# Macro views of the layout with a corrected obstruction (syn/macros.mk)
$(BZ_PNR_LEF_DIR)/%.lef: $(ASAP7_LEF_DIR)/%.lef scripts/macro_lef.py
	@mkdir -p $(@D)
	$(PYTHON) scripts/macro_lef.py $< $@

$(foreach unit,$(PNR_UNITS) $(PNR_PARTS),$(PNR_DIR)/$(unit)/flow/done): \
  $(addprefix $(BZ_PNR_LEF_DIR)/,$(addsuffix .lef,$(BZ_PNR_LEF_FIXES)))
