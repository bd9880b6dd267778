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
# paced_run(build folder, case file, extra options)
define paced_run
	@mkdir -p $(1)/cases
	@rm -rf $(1)/cases/$* $@.rc
	@PYTHONPATH=dv/model $(PYTHON) dv/model/gen.py --case $(2) --out $(1)/cases/$* > $@.gen 2>&1 \
	  || echo "generation of $* failed, see $@.gen"
	@$(call sim_cmd,$(PERF_FILELIST),bz_tb,1,+case_dir=$(1)/cases/$* +case=$* $(PERF_ARGS) $(3)) > $@ 2>&1; \
	  echo $$? > $@.rc
endef

$(PERF_BUILD)/%.log: tb-force
	$(call paced_run,$(PERF_BUILD),$(call perf_json,$*))

measure-perf: $(PERF_LOGS)
	@$(PYTHON) dv/perf/perf_table.py --build $(PERF_BUILD) --max-latency $(PERF_MAX_LATENCY) \
	  --min-busy $(PERF_MIN_BUSY) --busy-blocks $(PERF_BUSY_BLOCKS) --busy-passes $(PERF_BUSY_PASSES) $(PERF_CASES)

# Antenna schedule after a switch to a smaller N: how far the stream falls
# behind its line-rate schedule and where it catches up again, judged by
# switch_table.py. The cases live in dv/tests/cases/switch. Every case runs
# with each block's beats spread evenly over its period; the cases of
# SWITCH_BURST also run with one beat a cycle from each block's start
# (run name CASE@burst).
SWITCH_BUILD := $(BUILD)/switch
SWITCH_CASES ?= $(sort $(basename $(notdir $(wildcard dv/tests/cases/switch/*.json))))
SWITCH_BURST ?= n256_n64_x8 n256_n128_x4 n128x3_n64_x8
SWITCH_RUNS = $(SWITCH_CASES) $(addsuffix @burst,$(filter $(SWITCH_CASES),$(SWITCH_BURST)))
SWITCH_LOGS = $(addprefix $(SWITCH_BUILD)/,$(addsuffix .log,$(SWITCH_RUNS)))

switch_case = $(firstword $(subst @, ,$(1)))
switch_args = $(if $(findstring @burst,$(1)),+ant_burst)

.PHONY: measure-switch

$(SWITCH_BUILD)/%.log: tb-force
	$(call paced_run,$(SWITCH_BUILD),dv/tests/cases/switch/$(call switch_case,$*).json,+ant_schedule $(call switch_args,$*))

measure-switch: $(SWITCH_LOGS)
	@$(PYTHON) dv/perf/switch_table.py --build $(SWITCH_BUILD) --max-latency $(PERF_MAX_LATENCY) $(SWITCH_RUNS)
