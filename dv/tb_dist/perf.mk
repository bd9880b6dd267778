# Line-rate measurements of the distributed build

DIST_PERF_BUILD := $(BUILD)/dist-perf
DIST_PERF_FILELIST := dv/tb_dist/perf.f
DIST_PERF_DIR := dv/tests/cases/perf/dist

# A run is CASE@PACING, the pacing being burst or spread
DIST_PERF_RUNS ?= dist_paced@burst dist_paced@spread
DIST_PERF_ARGS = +sink=ready +seed=1 +no_llr_stall +max_latency=12000 +max_ru_stall=0

DIST_PERF_LOGS = $(addprefix $(DIST_PERF_BUILD)/,$(addsuffix .log,$(DIST_PERF_RUNS)))
dist_perf_case = $(firstword $(subst @, ,$(1)))
dist_perf_pace = $(word 2,$(subst @, ,$(1)))

.PHONY: measure-perf-dist
.PRECIOUS: $(DIST_PERF_BUILD)/cases/%/meta.json

$(DIST_PERF_BUILD)/cases/%/meta.json: $(DIST_PERF_DIR)/%.json $(DIST_MODEL_SRC)
	@mkdir -p $(@D)
	@$(DIST_GEN) --case $< --out $(@D) > $(@D).gen.log 2>&1 || \
	  { echo "generation of $* failed, see $(@D).gen.log"; rm -f $@; }

# The LLRs must match the model bit for bit, and the log keeps the measurements
$(DIST_PERF_BUILD)/%.log: dist-force | $(foreach run,$(DIST_PERF_RUNS),$(DIST_PERF_BUILD)/cases/$(call dist_perf_case,$(run))/meta.json)
	@name=$(call dist_perf_case,$*); \
	$(call sim_cmd,$(DIST_PERF_FILELIST),$(DIST_TOP),1,$(SIM_RANDOM_INIT_OPT)1 \
	  +case_dir=$(DIST_PERF_BUILD)/cases/$$name +case=$$name +ru_pace=$(call dist_perf_pace,$*) \
	  $(DIST_PERF_ARGS)) > $@ 2>&1 || true

# Every run is judged on its own figures, so a missing or unparsed line fails
measure-perf-dist: $(DIST_PERF_LOGS)
	@$(PYTHON) dv/tb_dist/perf_judge.py $(foreach run,$(DIST_PERF_RUNS),\
	  $(run)=$(DIST_PERF_BUILD)/$(run).log=$(DIST_PERF_BUILD)/cases/$(call dist_perf_case,$(run))/meta.json)
