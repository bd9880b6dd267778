# Line, branch and cover-point coverage of both builds

COV_BUILD := $(BUILD)/cov
COV_MIN ?= 90
COV_EXCLUDE := dv/cov/exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage
COV_REPORT := $(PYTHON) dv/cov/report.py --tool $(VERILATOR_COVERAGE)
COV_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 0 \
	--coverage-line --coverage-user -Irtl/include
COV_RUN_FLAGS := +verilator+rand+reset+2

# A failed check stops the run before the coverage data is written, so the
# coverage runs go on past errors and count any error message as a failure.
COV_RUN_FLAGS += +verilator+error+limit+1000
COV_RUN_OK = ! grep -q '%Error' $(1) && grep -q "case $(2): PASSED" $(1)

# The C++ of the coverage build has functions large enough to keep the
# compiler busy for many minutes at -Os, so the build uses -O1.
COV_CXX_OPT ?= -O1
COV_VERILATOR_FLAGS += -MAKEFLAGS OPT_FAST=$(COV_CXX_OPT) -MAKEFLAGS OPT_GLOBAL=$(COV_CXX_OPT)

# The cover points are added here until the central file list names them
COV_TOP_EXTRA := $(if $(shell grep -s bz_cover_chk $(TB_FILELIST)),,dv/checkers/bz_cover_chk.sv)
COV_SOURCES := $(shell find rtl dv/tb dv/tb_dist dv/checkers -name '*.v' -o -name '*.vh' \
	-o -name '*.sv' -o -name '*.f' 2>/dev/null)

COV_TOP_DATA := $(addprefix $(COV_BUILD)/top-runs/,$(addsuffix .dat,$(TOP_RUNS)))
COV_DIST_DATA := $(addprefix $(COV_BUILD)/dist-runs/,$(addsuffix .dat,$(DIST_RUNS)))

.PHONY: coverage cov-force

# Builds
$(COV_BUILD)/top/Vbz_tb: $(COV_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VERILATOR_FLAGS) -f $(TB_FILELIST) $(COV_TOP_EXTRA) --top-module $(TB_TOP) \
	  -Mdir $(@D) -o Vbz_tb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; false)

$(COV_BUILD)/dist/Vbz_tbd: $(COV_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VERILATOR_FLAGS) -f $(DIST_FILELIST) --top-module $(DIST_TOP) \
	  -Mdir $(@D) -o Vbz_tbd > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; false)

# Runs, named and generated as in test-top and test-dist. A failed run keeps
# its coverage data, and the result file records the failure.
$(COV_BUILD)/top-runs/%.dat: $(COV_BUILD)/top/Vbz_tb cov-force | $(TB_STAMPS)
	@mkdir -p $(@D)
	@rm -f $@
	@if [ -f $(TB_BUILD)/gen/$(tb_case).stamp ] && \
	  $< +verilator+seed+$(tb_seed) $(COV_RUN_FLAGS) $(tb_run_args) +verilator+coverage+file+$@ \
	  > $(@:.dat=.log) 2>&1 && $(call COV_RUN_OK,$(@:.dat=.log),$(tb_case)); \
	then echo PASS > $(@:.dat=.result); else echo FAIL > $(@:.dat=.result); fi; \
	touch $@; echo "$$(cat $(@:.dat=.result)) $* (coverage)"

$(COV_BUILD)/dist-runs/%.dat: $(COV_BUILD)/dist/Vbz_tbd cov-force | $(DIST_STAMPS)
	@mkdir -p $(@D)
	@rm -f $@
	@name=$(call dist_case,$*); \
	if [ -f $(DIST_BUILD)/gen/$$name.stamp ] && \
	  $< +verilator+seed+$(call dist_seed,$*) $(COV_RUN_FLAGS) $(call dist_run_args,$*) \
	    +verilator+coverage+file+$@ \
	  > $(@:.dat=.log) 2>&1 && $(call COV_RUN_OK,$(@:.dat=.log),$$name); \
	then echo PASS > $(@:.dat=.result); else echo FAIL > $(@:.dat=.result); fi; \
	touch $@; echo "$$(cat $(@:.dat=.result)) $* (coverage)"

# Merge and report. The report fails on a failed run that is not a known
# failure, a total under COV_MIN or a cover point never hit. A known failure
# must fail its listed check alone, as in test-top.
coverage: $(COV_TOP_DATA) $(COV_DIST_DATA)
	@$(call tb_judge,$(filter $(COV_BUILD)/top-runs/%,$(^:.dat=.result)),$(TB_VL_ERROR_RE))
	@$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$(for f in $^; do [ -s $$f ] && echo $$f; done)
	@$(COV_REPORT) --data $(COV_BUILD)/merged.dat --exclude $(COV_EXCLUDE) --min $(COV_MIN) \
	  --work $(COV_BUILD)/report \
	  --results $(filter-out $(addprefix $(COV_BUILD)/top-runs/,$(addsuffix .result,$(TB_KNOWN_FAIL))),$(^:.dat=.result))
