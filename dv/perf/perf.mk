# Throughput, latency and sustained-pass measurements on the RTL

PERF_BUILD := $(BUILD)/perf
PERF_FILELIST := dv/perf/perf.f
PERF_CASES ?= throughput $(sort $(basename $(notdir $(wildcard dv/tests/cases/perf/*.json))))
PERF_LOGS = $(addprefix $(PERF_BUILD)/,$(addsuffix .log,$(PERF_CASES)))
PERF_ARGS = +sink=ready +seed=1 +ant_spread +chn_gap=0 +no_llr_stall

perf_json = $(firstword $(wildcard dv/tests/cases/$(1).json dv/tests/cases/perf/$(1).json))

.PHONY: measure-perf

# One paced run per case: the LLRs must match the model bit for bit, and the
# log keeps the measurements
$(PERF_BUILD)/%.log: tb-force
	@mkdir -p $(PERF_BUILD)/cases
	@rm -rf $(PERF_BUILD)/cases/$*
	@PYTHONPATH=dv/model $(PYTHON) dv/model/gen.py --case $(call perf_json,$*) --out $(PERF_BUILD)/cases/$* > $@.gen 2>&1
	@$(call sim_cmd,$(PERF_FILELIST),bz_tb,1,+case_dir=$(PERF_BUILD)/cases/$* +case=$* $(PERF_ARGS)) > $@ 2>&1 || true

measure-perf: $(PERF_LOGS)
	@printf "%-16s %5s %6s %6s %10s %10s %8s %8s %s\n" case N passes blocks in-stall max-lat busy fifo result
	@status=0; for c in $(PERF_CASES); do \
	  log=$(PERF_BUILD)/$$c.log; meta=$(PERF_BUILD)/cases/$$c/meta.json; \
	  if grep -q "case $$c: PASSED" $$log; then res=PASSED; else res=FAILED; status=1; fi; \
	  n=$$($(PYTHON) -c "import json; m=json.load(open('$$meta')); print(m['n_values'][0], m['max_passes'], m['blocks'])" 2>/dev/null || echo "- - -"); \
	  stall=$$(sed -n 's/.*antenna backpressure [0-9]* cycles, \([0-9]*\) after.*/\1/p' $$log); \
	  lat=$$(sed -n 's/.*block latency over.*max \([0-9]*\).*/\1/p' $$log); \
	  busy=$$(sed -n 's/.*solver busy \([0-9.]*%\).*/\1/p' $$log); \
	  fifo=$$(sed -n 's/.*LLR FIFO \([0-9]*\) cycles.*/\1/p' $$log); \
	  set -- $$n; printf "%-16s %5s %6s %6s %10s %10s %8s %8s %s\n" $$c $$1 $$2 $$3 "$${stall:--}" "$${lat:--}" "$${busy:--}" "$${fifo:--}" $$res; \
	done; exit $$status
