# Top-level testbench of the central build

TB_BUILD := $(BUILD)/tb
TB_CASES_DIR := $(BUILD)/cases
TB_FILELIST := dv/tb/tb.f
TB_TOP := bz_tb
TB_GEN := PYTHONPATH=dv/model $(PYTHON) dv/model/gen.py
TB_MODEL_SRC := $(wildcard dv/model/gen.py dv/model/bzmodel/*.py)

# Every case of the central build (the dist_ cases are the distributed
# build's) runs once with a random sink. The extra runs add an always-ready
# sink, mid-pass freezes, resets in mid-traffic and short power-up resets. A
# run is CASE@SINK@SEED, with @reset for a reset test, whose seed modulo 3
# picks where rst_n falls between two edges, or @shortE for a power-up reset
# held low across only E rising edges.
ifndef TOP_CASES
TOP_CASES := $(filter-out dist_%,$(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json)))))
endif
TOP_SEED ?= 1
TOP_EXTRA_RUNS ?= smoke@ready@2 multipass@freeze@3 mod_n128@freeze@4 mixed@ready@5 \
	slot_switch@random@6@reset mod_n64@freeze@7@reset slot_switch@ready@8@reset \
	$(TOP_SHORT_RESET_RUNS)

# Two and three edges are the shortest resets the interface allows. Each
# length starts from eight random states of its own, because a control flop
# left out of the reset shows only from some of them.
TOP_SHORT_RESET_RUNS ?= $(foreach s,1 2 3 4 5 6 7 8,smoke@random@$(s)@short2) \
	$(foreach s,9 10 11 12 13 14 15 16,smoke@random@$(s)@short3)
TOP_RUNS ?= $(foreach c,$(TOP_CASES),$(c)@$(or $(TB_SINK_$(c)),random)@$(TOP_SEED)) \
	$(foreach r,$(TOP_EXTRA_RUNS),$(if $(filter $(firstword $(subst @, ,$(r))),$(TOP_CASES)),$(r)))

# Per-case settings. The line-rate cases pace every antenna block over its
# symbol time, drain the LLRs with an always-ready sink and hold the latency
# and backpressure targets.
TB_LINE_RATE_CASES := throughput switch_n256_n64 switch_n256_n128 switch_n64_n256 switch_n128_n256 \
	switch_p4_p1_n64
TB_LINE_RATE_ARGS := +ant_spread +chn_gap=0 +max_latency=12000 +max_ant_stall=0
$(foreach c,$(TB_LINE_RATE_CASES),$(eval TB_SINK_$(c) := ready)$(eval TB_ARGS_$(c) := $(TB_LINE_RATE_ARGS)))

TB_RESULTS := $(addprefix $(TB_BUILD)/runs/,$(addsuffix .result,$(TOP_RUNS)))
TB_VL_RESULTS := $(addprefix $(TB_BUILD)/vl-runs/,$(addsuffix .result,$(TOP_RUNS)))
TB_STAMPS := $(addprefix $(TB_BUILD)/gen/,$(addsuffix .stamp,$(sort $(foreach r,$(TOP_RUNS),$(firstword $(subst @, ,$(r)))))))

TB_VL_DIR := $(TB_BUILD)/verilator
TB_VL_FLAGS ?=

.PHONY: test-top test-top-verilator tb-force

# Case generation. A failed generation leaves no stamp, so its runs fail and
# the next make tries again.
$(TB_BUILD)/gen/%.stamp: dv/tests/cases/%.json $(TB_MODEL_SRC)
	@mkdir -p $(@D) $(TB_CASES_DIR)
	@rm -rf $(TB_CASES_DIR)/$*
	@if $(TB_GEN) --case $< --out $(TB_CASES_DIR)/$* > $(TB_BUILD)/gen/$*.log 2>&1; \
	then touch $@; else echo "generation of $* failed, see $(TB_BUILD)/gen/$*.log"; fi

# Fields of a run name, inside a run's recipe
tb_case = $(word 1,$(subst @, ,$*))
tb_sink = $(word 2,$(subst @, ,$*))
tb_seed = $(word 3,$(subst @, ,$*))
tb_mode = $(word 4,$(subst @, ,$*))

tb_cycle_limit = $$($(PYTHON) -c "import json; print(int(json.load(open('$(TB_CASES_DIR)/$(tb_case)/meta.json')).get('cycle_limit', 0)))" 2>/dev/null || echo 0)

tb_run_args = +case_dir=$(TB_CASES_DIR)/$(tb_case) +case=$(tb_case) +sink=$(tb_sink) \
	+seed=$(tb_seed) $(if $(filter reset,$(tb_mode)),+reset_test) \
	$(if $(filter short%,$(tb_mode)),+power_reset_edges=$(patsubst short%,%,$(tb_mode))) $(TB_ARGS_$(tb_case)) \
	+cycle_limit=$(tb_cycle_limit)

# One simulation, from a random initial state. The run passes when the
# simulator exits 0 and the testbench printed its PASSED line.
$(TB_BUILD)/runs/%.result: tb-force | $(TB_STAMPS)
	@mkdir -p $(@D)
	@if [ -f $(TB_BUILD)/gen/$(tb_case).stamp ] && \
	  $(call sim_cmd,$(TB_FILELIST),$(TB_TOP),$(tb_seed),$(SIM_RANDOM_INIT_OPT)$(tb_seed) $(tb_run_args)) \
	  > $(@:.result=.log) 2>&1 && grep -q "case $(tb_case): PASSED" $(@:.result=.log); \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $*"

# Runs that fail today, each listed with the one check it fails and the
# reason. Such a run is reported as failed but does not fail the target, as
# long as that check is the only one that failed and every error message of
# its log is that check's. Any other failure fails the target.
TB_KNOWN_FAILURES := dv/tests/known_failures.txt
TB_KNOWN_FAIL := $(shell awk 'BEGIN { RS = "" } { print $$1 }' $(TB_KNOWN_FAILURES))
tb_judge = $(PYTHON) dv/tb/judge_runs.py --known $(TB_KNOWN_FAILURES) --errors '$(2)' $(1)

# Error lines of a Verilator run's log. They can start with the time, as in
# "[3] %Error: ...", so the pattern is not anchored.
TB_VL_ERROR_RE := %(Error|Fatal)

test-top: $(TB_RESULTS)
	@$(call tb_judge,$(TB_RESULTS),$(SIM_ERROR_RE))

# The same runs on a Verilator build, which later carries coverage.
$(TB_VL_DIR)/Vbz_tb: tb-force
	@mkdir -p $(TB_VL_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 0 -Irtl/include -f $(TB_FILELIST) \
	  --top-module $(TB_TOP) -Mdir $(TB_VL_DIR) -o Vbz_tb $(TB_VL_FLAGS) > $(TB_VL_DIR)/build.log 2>&1 \
	  || (tail -40 $(TB_VL_DIR)/build.log; false)

# Verilator stops at the first error by default. These runs go on, so that a
# known failure still prints its failed checks, and pass only without any
# error line.
$(TB_BUILD)/vl-runs/%.result: $(TB_VL_DIR)/Vbz_tb | $(TB_STAMPS)
	@mkdir -p $(@D)
	@if [ -f $(TB_BUILD)/gen/$(tb_case).stamp ] && \
	  $(TB_VL_DIR)/Vbz_tb +verilator+seed+$(tb_seed) +verilator+rand+reset+2 +verilator+error+limit+1000 \
	  $(tb_run_args) > $(@:.result=.log) 2>&1 && grep -q "case $(tb_case): PASSED" $(@:.result=.log) && \
	  ! grep -Eq '$(TB_VL_ERROR_RE)' $(@:.result=.log); \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $* (verilator)"

test-top-verilator: $(TB_VL_RESULTS)
	@$(call tb_judge,$(TB_VL_RESULTS),$(TB_VL_ERROR_RE))

# The known-failure judgement itself, on made-up logs
.PHONY: test-judge
test: test-judge

test-judge:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tb/tests
