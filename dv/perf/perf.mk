# Throughput, latency and sustained-pass measurements on the RTL

PERF_BUILD := $(BUILD)/perf
PERF_FILELIST := dv/perf/perf.f
PERF_CASES ?= throughput $(sort $(basename $(notdir $(wildcard dv/tests/cases/perf/*.json))))
PERF_LOGS = $(addprefix $(PERF_BUILD)/,$(addsuffix .log,$(PERF_CASES)))
PERF_ARGS = +sink=ready +seed=1 +ant_spread +chn_gap=0 +no_llr_stall

perf_json = $(firstword $(wildcard dv/tests/cases/$(1).json dv/tests/cases/perf/$(1).json))

.PHONY: measure-perf

# Line-rate targets, judged by perf_table.py
PERF_MAX_LATENCY := 12000
PERF_MIN_BUSY := 85
PERF_BUSY_BLOCKS := 50
PERF_BUSY_PASSES := 4

# One paced run per case. The log keeps the measurements and the .rc file the
# simulator's exit status, so a crash or a failed assertion fails the row.
$(PERF_BUILD)/%.log: tb-force
	@mkdir -p $(PERF_BUILD)/cases
	@rm -rf $(PERF_BUILD)/cases/$* $@.rc
	@PYTHONPATH=dv/model $(PYTHON) dv/model/gen.py --case $(call perf_json,$*) --out $(PERF_BUILD)/cases/$* > $@.gen 2>&1 \
	  || echo "generation of $* failed, see $@.gen"
	@$(call sim_cmd,$(PERF_FILELIST),bz_tb,1,+case_dir=$(PERF_BUILD)/cases/$* +case=$* $(PERF_ARGS)) > $@ 2>&1; \
	  echo $$? > $@.rc

measure-perf: $(PERF_LOGS)
	@$(PYTHON) dv/perf/perf_table.py --build $(PERF_BUILD) --max-latency $(PERF_MAX_LATENCY) \
	  --min-busy $(PERF_MIN_BUSY) --busy-blocks $(PERF_BUSY_BLOCKS) --busy-passes $(PERF_BUSY_PASSES) $(PERF_CASES)
