# Layout of each unit by laypnr under the OpenROAD flow scripts, from a
# netlist of gatesyn. Units, sources and the flow settings are in syn/pnr.

PNR_EXE ?= $(shell command -v $(PNR))
PNR_CORES ?= 4
PNR_SYN_THREADS ?= 4
PNR_TIME ?= /usr/bin/time -v
# laypnr's macro placer narrows a halo where it finds no room, unless told to
# keep it. syn/pnr/config.mk adds these to the placement of the units whose
# macros need their whole halo.
PNR_MACRO_PLACE_OPTS ?= -use_full_halo -keep_gaps

pnr_unit_dir = $(PNR_DIR)/$(1)
pnr_flow_dir = $(PNR_DIR)/$(1)/flow
pnr_reports = $(PNR_DIR)/$(1)/flow/reports/asap7/bz_$(1)/base
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/bz_$(1)/base
pnr_logs = $(PNR_DIR)/$(1)/flow/logs/asap7/bz_$(1)/base

.PHONY: pnr pnr-table $(addprefix pnr-,$(PNR_UNITS) $(PNR_PARTS)) $(addprefix pnr-signoff-,$(PNR_UNITS) $(PNR_PARTS))
.SECONDARY:

# Source list of one unit
$(PNR_DIR)/%/sources.f: | syn/pnr/units.mk
	$(shell mkdir -p $(@D))$(file > $@,$(call pnr_sources,$*))

# Unit synthesis at the slow corner, keeping the stages for the equivalence hints
$(PNR_DIR)/%/synth/netlist.v: $(PNR_DIR)/%/sources.f $(SYN_RTL) $(SYN_SDC) $(SYNTH_SCRIPT) syn/macros.mk
	rm -rf $(@D)
	mkdir -p $(@D)
	SYN_TOP=bz_$* \
	SYN_RESET=rst_n \
	SYN_FILES=$< \
	SYN_SDC=$(SYN_SDC) \
	SYN_LIBS="$(ASAP7_SS_LIBS) $(BZ_MACRO_LIBS)" \
	SYN_LEFS="$(ASAP7_TECH_LEF) $(ASAP7_CELL_LEF) $(BZ_MACRO_LEFS)" \
	SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	SYN_THREADS=$(PNR_SYN_THREADS) \
	SYN_OUT=$(@D) \
	SYN_STAGES=$(@D)/stages \
	$(PNR_TIME) $(SYNTH_RUN) > $(@D)/synth.log 2>&1 || { tail -n 30 $(@D)/synth.log; exit 1; }
	cp $(@D)/bz_$*.v $@

# Layout from the netlist to GDS. The flow is started afresh, because it
# would otherwise redo synthesis from the Verilog sources.
$(PNR_DIR)/%/flow/done: $(PNR_DIR)/%/synth/netlist.v $(PNR_CONFIG) $(SYN_SDC)
	rm -rf $(call pnr_flow_dir,$*)
	mkdir -p $(call pnr_flow_dir,$*)
	cd $(call pnr_flow_dir,$*) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  $(PNR_TIME) $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  BZ_UNIT=bz_$* \
	  BZ_NETLIST=$(abspath $<) \
	  WORK_HOME=$(abspath $(call pnr_flow_dir,$*)) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  BZ_MACRO_PLACE_OPTS="$(PNR_MACRO_PLACE_OPTS)" \
	  NUM_CORES=$(PNR_CORES) \
	  finish > flow.log 2>&1 || { tail -n 40 flow.log; exit 1; }
	git log -1 --format=%H -- rtl > $(call pnr_flow_dir,$*)/rtl_commit
	touch $@

# Sign-off figures again from a finished layout, after a change of the report
$(addprefix pnr-signoff-,$(PNR_UNITS) $(PNR_PARTS)): pnr-signoff-%: $(PNR_DIR)/%/flow/done
	CORNERS="WC BC" \
	WC_LIB_FILES="$(PNR_WC_LIBS)" \
	BC_LIB_FILES="$(PNR_BC_LIBS)" \
	RESULTS_DIR=$(call pnr_results,$*) \
	REPORTS_DIR=$(call pnr_reports,$*) \
	$(PNR) -no_init -exit syn/pnr/signoff.tcl > $(PNR_DIR)/$*/signoff.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/signoff.log; exit 1; }
	$(PYTHON) $(PNR_CHECK) --unit $* --reports $(call pnr_reports,$*) --logs $(call pnr_logs,$*) \
	  --commit $(call pnr_flow_dir,$*)/rtl_commit --out $(PNR_DIR)/$*/check.txt

# The check is run on every call and fails the target on any miss
$(addprefix pnr-,$(PNR_UNITS) $(PNR_PARTS)): pnr-%: $(PNR_DIR)/%/flow/done
	$(PYTHON) $(PNR_CHECK) --unit $* --reports $(call pnr_reports,$*) --logs $(call pnr_logs,$*) \
	  --commit $(call pnr_flow_dir,$*)/rtl_commit --out $(PNR_DIR)/$*/check.txt

# One layout at a time: each already uses PNR_CORES
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; done; \
	$(MAKE) --no-print-directory pnr-table; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi

pnr-table:
	$(PYTHON) $(PNR_CHECK) --table $(wildcard $(addsuffix /check.txt,$(addprefix $(PNR_DIR)/,$(PNR_UNITS) $(PNR_PARTS))))

# Equivalence of each routed netlist with its RTL. eqcheck wants its inputs
# one folder below the folder it runs in, and no symbolic links.
comma := ,
EQUIV_WALL ?= 3600
EQUIV_THREADS ?= 2
# The macros are library cells here, so the stages of synthesis can be read
EQUIV_LIBS = $(ASAP7_SS_LIBS) $(BZ_MACRO_LIBS)
equiv_dir = $(PNR_DIR)/$(1)/equiv

.PHONY: equiv equiv-table $(addprefix equiv-,$(PNR_UNITS) $(PNR_PARTS))

$(PNR_DIR)/%/equiv/result.txt: $(PNR_DIR)/%/flow/done
	rm -rf $(@D)
	mkdir -p $(@D)/in
	$(SYNTH) ref --top bz_$* $(addprefix --blackbox ,$(BZ_MACROS)) \
	  -o $(@D)/in/ref.v --findings $(@D)/findings.txt -f $(PNR_DIR)/$*/sources.f \
	  $(wildcard rtl/common/macros/*.v) > $(@D)/ref.log 2>&1 \
	  || { tail -n 20 $(@D)/ref.log; echo "FAIL reference" > $@; exit 1; }
	cp $(call pnr_results,$*)/6_final.v $(@D)/in/net.v
	cp -r $(PNR_DIR)/$*/synth/stages $(@D)/in/st
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v']"; \
	  echo "  - ['in/net.v']"; \
	  echo "verilog_design1_top: 'bz_$*'"; \
	  echo "verilog_design2_top: 'bz_$*'"; \
	  echo "liberty_files: [$(subst $() ,$(comma) ,$(foreach l,$(EQUIV_LIBS),'$(l)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: 2"; \
	  echo "hints: ['in/st']"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "threads: $(EQUIV_THREADS)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'equiv.log'"; } > $(@D)/job.yaml
	cd $(@D) && $(PNR_TIME) $(EQUIV) --config job.yaml > run.log 2>&1; \
	  status=$$?; verdict=$$(grep -o "Verdict: .*" run.log | tail -n 1); \
	  if [ $$status -eq 0 ]; then echo "PASS $$verdict" > result.txt; \
	  else echo "FAIL exit $$status $$verdict" > result.txt; fi
	@cat $@

$(addprefix equiv-,$(PNR_UNITS) $(PNR_PARTS)): equiv-%: $(PNR_DIR)/%/equiv/result.txt
	@echo "$*: $$(cat $<)"; grep -q "^PASS" $<

equiv:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory equiv-$$unit || failed="$$failed $$unit"; done; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi
