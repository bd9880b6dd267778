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

.PHONY: synth

synth: $(SYN_NETLIST)

$(SYN_NETLIST): $(SYN_LIST) $(SYN_SDC) $(SYN_RTL) $(SYNTH_SCRIPT) syn/macros.mk
	mkdir -p $(SYN_DIR)
	SYN_TOP=$(SYN_TOP) \
	SYN_RESET=$(SYN_RESET) \
	SYN_FILES=$(SYN_LIST) \
	SYN_SDC=$(SYN_SDC) \
	SYN_LIBS="$(ASAP7_SS_LIBS) $(BZ_MACRO_LIBS)" \
	SYN_LEFS="$(ASAP7_TECH_LEF) $(ASAP7_CELL_LEF) $(BZ_MACRO_LEFS)" \
	SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	SYN_THREADS=$(SYN_THREADS) \
	SYN_OUT=$(SYN_DIR) \
	$(SYNTH_RUN) > $(SYN_DIR)/synth.log 2>&1 || { tail -n 30 $(SYN_DIR)/synth.log; exit 1; }
	cat $(SYN_DIR)/results.rpt $(SYN_DIR)/memories.rpt
