# Line, branch and cover-point coverage of the precoder

PC_COV_BUILD := $(BUILD)/pc_cov
PC_COV_EXCLUDE := dv/cov/pc_exclusions.txt
PC_COV_PLAN_INSTANCE := u_pc_cover_chk

# Verilator's own build jobs, all cores unless set
PC_COV_BUILD_JOBS ?= 0
PC_COV_VERILATOR_FLAGS := $(subst -j 0,-j $(PC_COV_BUILD_JOBS),$(COV_VERILATOR_FLAGS)) \
	$(if $(PC_TB_BETA_BUSY),-DPC_TB_BETA_BUSY=$(PC_TB_BETA_BUSY))
PC_COV_SOURCES := $(shell find rtl dv/pc_tb dv/checkers dv/tb -name '*.v' -o -name '*.vh' \
	-o -name '*.sv' -o -name '*.f' 2>/dev/null)

PC_COV_DATA := $(addprefix $(PC_COV_BUILD)/runs/,$(addsuffix .dat,$(PC_RUNS)))

.PHONY: coverage-pc

$(PC_COV_BUILD)/tb/Vbz_pc_tb: $(PC_COV_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(PC_COV_VERILATOR_FLAGS) -f $(PC_TB_FILELIST) --top-module $(PC_TB_TOP) \
	  -Mdir $(@D) -o Vbz_pc_tb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; false)

# Runs, named and set up as in test-pc-top, with the same reruns that place
# a case's limit commits at the beta steps it aims at. A failed run keeps its
# coverage data, and its result file records the failure.
$(PC_COV_BUILD)/runs/%.dat: $(PC_COV_BUILD)/tb/Vbz_pc_tb cov-force | $(PC_TB_STAMPS)
	@mkdir -p $(@D)
	@rm -f $@
	@$(call pc_plan_loop,[ -f $(PC_TB_BUILD)/gen/$(pc_case).stamp ] && \
	  $< +verilator+seed+$(pc_seed) $(COV_RUN_FLAGS) $(filter-out +define+%,$(pc_run_args)) \
	  $(call pc_plan_args,$(@:.dat=)) +verilator+coverage+file+$@ > $(@:.dat=.log) 2>&1 && \
	  $(call COV_RUN_OK,$(@:.dat=.log),$(pc_case)),$(@:.dat=.plan),$(@:.dat=.record)); \
	if [ $$ok -eq 1 ]; then echo PASS > $(@:.dat=.result); else echo FAIL > $(@:.dat=.result); fi; \
	touch $@; echo "$$(cat $(@:.dat=.result)) $* (coverage)"

# Merge and report. The report fails on a failed run, a total under COV_MIN,
# a test plan cover point never hit or data it cannot read.
coverage-pc: $(PC_COV_DATA)
	@$(VERILATOR_COVERAGE) --write $(PC_COV_BUILD)/merged.dat $$(for f in $^; do [ -s $$f ] && echo $$f; done)
	@$(COV_REPORT) --data $(PC_COV_BUILD)/merged.dat --exclude $(PC_COV_EXCLUDE) --min $(COV_MIN) \
	  --plan-instance $(PC_COV_PLAN_INSTANCE) --work $(PC_COV_BUILD)/report --results $(^:.dat=.result)
