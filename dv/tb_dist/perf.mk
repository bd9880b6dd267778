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

measure-perf-dist: $(DIST_PERF_LOGS)
	@printf "%-24s %5s %6s %6s %9s %9s %9s %8s %8s %s\n" run N passes blocks ru-stall mean-lat max-lat busy fifo result
	@status=0; for run in $(DIST_PERF_RUNS); do \
	  name=$${run%%@*}; log=$(DIST_PERF_BUILD)/$$run.log; meta=$(DIST_PERF_BUILD)/cases/$$name/meta.json; \
	  if grep -q "case $$name: PASSED" $$log; then res=PASSED; else res=FAILED; status=1; fi; \
	  n=$$($(PYTHON) -c "import json; m=json.load(open('$$meta')); s=m['slots'][0]; print(s['n'], s['passes'], m['blocks'])" 2>/dev/null || echo "- - -"); \
	  stall=$$(sed -n '/^\[meas\]/s/.*radio-unit backpressure \([0-9]*\) cycles.*/\1/p' $$log); \
	  mean=$$(sed -n 's/.*block latency over.*mean \([0-9]*\),.*/\1/p' $$log); \
	  lat=$$(sed -n 's/.*block latency over.*max \([0-9]*\).*/\1/p' $$log); \
	  busy=$$(sed -n 's/.*solver busy \([0-9.]*%\).*/\1/p' $$log); \
	  fifo=$$(sed -n 's/.*LLR FIFO \([0-9]*\) cycles.*/\1/p' $$log); \
	  set -- $$n; printf "%-24s %5s %6s %6s %9s %9s %9s %8s %8s %s\n" $$run $$1 $$2 $$3 "$${stall:--}" "$${mean:--}" "$${lat:--}" "$${busy:--}" "$${fifo:--}" $$res; \
	done; exit $$status
