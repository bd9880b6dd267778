# Line, branch and cover-point coverage of the estimator

CE_COV_BUILD := $(BUILD)/ce_cov
CE_COV_EXCLUDE := dv/cov/exclusions.txt dv/cov/ce_exclusions.txt
CE_COV_PLAN_INSTANCE := u_ce_top_chk u_ce_cover_chk

# Verilator's own build jobs, all cores unless set
CE_COV_BUILD_JOBS ?= 0
CE_COV_VERILATOR_FLAGS := $(subst -j 0,-j $(CE_COV_BUILD_JOBS),$(COV_VERILATOR_FLAGS))

# The estimator's cover checker is added here until its file list names it
CE_COV_EXTRA := $(if $(shell grep -s bz_ce_cover_chk $(CE_TB_FILELIST)),,$(wildcard dv/checkers/bz_ce_cover_chk.sv))
CE_COV_SOURCES := $(shell find rtl dv/ce_tb dv/checkers dv/tb -name '*.v' -o -name '*.vh' \
	-o -name '*.sv' -o -name '*.f' 2>/dev/null)

CE_COV_DATA := $(addprefix $(CE_COV_BUILD)/runs/,$(addsuffix .dat,$(CE_RUNS)))

.PHONY: coverage-ce

$(CE_COV_BUILD)/tb/Vbz_ce_tb: $(CE_COV_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(CE_COV_VERILATOR_FLAGS) -f $(CE_TB_FILELIST) $(CE_COV_EXTRA) --top-module $(CE_TB_TOP) \
	  -Mdir $(@D) -o Vbz_ce_tb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; false)

# Runs, named and set up as in test-ce-top. A failed run keeps its coverage
# data, and its result file records the failure.
$(CE_COV_BUILD)/runs/%.dat: $(CE_COV_BUILD)/tb/Vbz_ce_tb cov-force | $(CE_TB_STAMPS)
	@mkdir -p $(@D)
	@rm -f $@
	@if [ -f $(CE_TB_BUILD)/gen/$(ce_case).stamp ] && \
	  $< +verilator+seed+$(ce_seed) $(COV_RUN_FLAGS) $(ce_run_args) +verilator+coverage+file+$@ \
	  > $(@:.dat=.log) 2>&1 && $(call COV_RUN_OK,$(@:.dat=.log),$(ce_case)); \
	then echo PASS > $(@:.dat=.result); else echo FAIL > $(@:.dat=.result); fi; \
	touch $@; echo "$$(cat $(@:.dat=.result)) $* (coverage)"

# Merge and report. The report fails on a failed run, a total under COV_MIN,
# a test plan cover point never hit or data it cannot read.
coverage-ce: $(CE_COV_DATA)
	@$(VERILATOR_COVERAGE) --write $(CE_COV_BUILD)/merged.dat $$(for f in $^; do [ -s $$f ] && echo $$f; done)
	@$(COV_REPORT) --data $(CE_COV_BUILD)/merged.dat --exclude $(CE_COV_EXCLUDE) --min $(COV_MIN) \
	  --plan-instance $(CE_COV_PLAN_INSTANCE) --work $(CE_COV_BUILD)/report --results $(^:.dat=.result)
