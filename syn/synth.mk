# Full-size synthesis of the central build at the slow corner

include syn/macros.mk

BUILD ?= build
SYN_DIR := $(BUILD)/synth
SYN_TOP := bz_central_top
SYN_RESET := rst_n
SYN_LIST := syn/central_syn.f
SYN_SDC := syn/bz.sdc
SYN_THREADS ?= $(shell nproc)
SYN_RTL := $(wildcard rtl/*/*.v rtl/*/*.vh rtl/include/*.vh)
SYN_NETLIST := $(SYN_DIR)/$(SYN_TOP).v

SYN_ENV = \
	SYN_RESET=$(SYN_RESET) \
	SYN_SDC=$(SYN_SDC) \
	SYN_LIBS="$(ASAP7_SS_LIBS) $(BZ_MACRO_LIBS)" \
	SYN_LEFS="$(ASAP7_TECH_LEF) $(ASAP7_CELL_LEF) $(BZ_MACRO_LEFS)" \
	SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	SYN_THREADS=$(SYN_THREADS)

.PHONY: synth synth-unit

synth: $(SYN_NETLIST)
	$(SYNTH_CHECK) $(SYN_DIR) --log $(SYN_DIR)/synth.log --name $(SYN_TOP)

$(SYN_NETLIST): $(SYN_LIST) $(SYN_SDC) $(SYN_RTL) $(SYNTH_SCRIPT) syn/macros.mk
	mkdir -p $(SYN_DIR)
	$(SYN_ENV) \
	SYN_TOP=$(SYN_TOP) \
	SYN_FILES=$(SYN_LIST) \
	SYN_OUT=$(SYN_DIR) \
	$(SYNTH_RUN) > $(SYN_DIR)/synth.log 2>&1 || { tail -n 30 $(SYN_DIR)/synth.log; exit 1; }
	cat $(SYN_DIR)/results.rpt $(SYN_DIR)/memories.rpt

# The estimator's full netlist, built as the central one is, for its
# gate-level runs
SYN_CE_TOP := bz_ce_top
SYN_CE_LIST := syn/estimator_syn.f
SYN_CE_DIR := $(BUILD)/synth-estimator
SYN_CE_NETLIST := $(SYN_CE_DIR)/$(SYN_CE_TOP).v

.PHONY: synth-estimator

synth-estimator: $(SYN_CE_NETLIST)
	$(SYNTH_CHECK) $(SYN_CE_DIR) --log $(SYN_CE_DIR)/synth.log --name $(SYN_CE_TOP)

$(SYN_CE_NETLIST): $(SYN_CE_LIST) $(SYN_SDC) $(SYN_RTL) $(SYNTH_SCRIPT) syn/macros.mk
	mkdir -p $(SYN_CE_DIR)
	$(SYN_ENV) \
	SYN_TOP=$(SYN_CE_TOP) \
	SYN_FILES=$(SYN_CE_LIST) \
	SYN_OUT=$(SYN_CE_DIR) \
	$(SYNTH_RUN) > $(SYN_CE_DIR)/synth.log 2>&1 || { tail -n 30 $(SYN_CE_DIR)/synth.log; exit 1; }
	cat $(SYN_CE_DIR)/results.rpt $(SYN_CE_DIR)/memories.rpt

# One unit on its own, with the same libraries, macros and constraints, for
# example make synth-unit SYN_UNIT=bz_solver. The unit's ports take the port
# budgets of the constraints, so paths from its inputs are listed apart.
# Estimator units (bz_ce_*) and precoder units (bz_pc_*) read their own
# block's source list.
SYN_UNIT ?=
SYN_UNIT_TOP = $(if $(filter bz_%,$(SYN_UNIT)),$(SYN_UNIT),bz_$(SYN_UNIT))
SYN_UNIT_DIR = $(BUILD)/synth-$(SYN_UNIT)
SYN_UNIT_LIST = $(if $(filter bz_ce_%,$(SYN_UNIT_TOP)),syn/estimator_syn.f,$(if $(filter bz_pc_%,$(SYN_UNIT_TOP)),syn/precoder_syn.f,syn/units_syn.f))

synth-unit:
	@test -n "$(SYN_UNIT)" || { echo "set SYN_UNIT, for example SYN_UNIT=bz_solver"; exit 1; }
	rm -rf $(SYN_UNIT_DIR)
	mkdir -p $(SYN_UNIT_DIR)
	$(SYN_ENV) \
	SYN_TOP=$(SYN_UNIT_TOP) \
	SYN_FILES=$(SYN_UNIT_LIST) \
	SYN_OUT=$(SYN_UNIT_DIR) \
	$(SYNTH_RUN) > $(SYN_UNIT_DIR)/synth.log 2>&1 || { tail -n 30 $(SYN_UNIT_DIR)/synth.log; exit 1; }
	cat $(SYN_UNIT_DIR)/results.rpt
	$(SYNTH_CHECK) $(SYN_UNIT_DIR) --log $(SYN_UNIT_DIR)/synth.log --name $(SYN_UNIT_TOP)

# The constraints as the layout's timer reads them, on the synthesized
# netlist. Any warning or error while reading them fails.
STA ?= sta
SDC_CHECK_TOP ?= $(SYN_TOP)
SDC_CHECK_NETLIST ?= $(SYN_NETLIST)
SDC_CHECK_LOG = $(dir $(SDC_CHECK_NETLIST))sdc_check.log

.PHONY: sdc-check

sdc-check: $(SDC_CHECK_NETLIST)
	SDC_CHECK_LIBS="$(ASAP7_SS_LIBS) $(BZ_MACRO_LIBS)" \
	SDC_CHECK_NETLIST=$(SDC_CHECK_NETLIST) \
	SDC_CHECK_TOP=$(SDC_CHECK_TOP) \
	SDC_CHECK_SDC=$(SYN_SDC) \
	$(STA) -no_init -no_splash -exit syn/sdc_check.tcl > $(SDC_CHECK_LOG) 2>&1
	awk '/^sdc read begin$$/ { on = 1; next } \
		/^sdc read end$$/ { on = 0; done = 1 } \
		on && /Warning|Error/ { bad = 1; print } \
		END { exit !(done && !bad) }' $(SDC_CHECK_LOG)
	grep -A1 "unconstrained endpoint" $(SDC_CHECK_LOG) || true
	@echo "constraints read cleanly: $(SYN_SDC) on $(SDC_CHECK_TOP)"
