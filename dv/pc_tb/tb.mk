# Top-level testbench of the precoder

PC_TB_BUILD := $(BUILD)/pc_tb
PC_TB_CASES_DIR := $(PC_TB_BUILD)/cases
PC_TB_FILELIST ?= dv/pc_tb/tb.f
PC_TB_TOP := bz_pc_tb
PC_TB_CASE_SRC ?= dv/tests/cases/pc
PC_TB_GEN := $(PYTHON) dv/pc_model/gen.py
PC_TB_MODEL_SRC := $(wildcard dv/pc_model/*.py dv/pc_model/*/*.py)

# With PC_FAIL_FAST set, the first failed run stops make.
PC_FAIL_FAST ?=

# A run ends at this many errors, failed
PC_TB_ERROR_LIMIT ?= 50

# The DUT's beta-step busy flag, a hierarchical name under the testbench,
# lets a limit commit land in the exact cycle a step starts. Without it the
# commit is placed inside the step from port timing alone.
PC_TB_BETA_BUSY ?= u_dut.pow_beta_busy
PC_TB_DEFINES := $(if $(PC_TB_BETA_BUSY),+define+PC_TB_BETA_BUSY=$(PC_TB_BETA_BUSY))

# Every case runs once with the sink and symbol pacing of its meta.json. A run
# is CASE@SEED, CASE@SEED@SINK (ready, random, stretch) or
# CASE@SEED@SINK@SYMBOLS (paced, burst). The extra runs take the reset case
# through all three release offsets (the seed modulo 3) and give other cases
# the other sinks and bursty symbols. The short power-up resets run from
# eight starting states each, because a flop left out of the reset shows only
# on some of them.
ifndef PC_CASES
PC_CASES := $(sort $(basename $(notdir $(wildcard $(PC_TB_CASE_SRC)/*.json))))
endif
PC_SEED ?= 1
PC_EXTRA_RUNS ?= reset_mid@2@random reset_mid@3@ready mixed@2@stretch@burst mixed@3@random@burst \
	every_n@2@random@burst sink_hold_block@2@stretch tag_wrap@2@random@burst mask_change@2@stretch \
	mixed_long@2@stretch@burst mixed_damage@3@random@burst early_end_held@2@random limits_commit@2@random \
	$(foreach s,2 3 4 5 6 7 8,reset_short_1@$(s) reset_short_2@$(s))
PC_RUNS ?= $(foreach c,$(PC_CASES),$(c)@$(PC_SEED)) \
	$(foreach r,$(PC_EXTRA_RUNS),$(if $(filter $(firstword $(subst @, ,$(r))),$(PC_CASES)),$(r)))

PC_TB_RESULTS := $(addprefix $(PC_TB_BUILD)/runs/,$(addsuffix .result,$(PC_RUNS)))
PC_TB_STAMPS := $(addprefix $(PC_TB_BUILD)/gen/,$(addsuffix .stamp,$(sort $(foreach r,$(PC_RUNS),$(firstword $(subst @, ,$(r)))))))

.PHONY: test-pc-top pc-tb-force

# Case generation. A failed generation leaves no stamp, so its runs fail and
# the next make tries again.
$(PC_TB_BUILD)/gen/%.stamp: $(PC_TB_CASE_SRC)/%.json $(PC_TB_MODEL_SRC)
	@mkdir -p $(@D) $(PC_TB_CASES_DIR)
	@rm -rf $(PC_TB_CASES_DIR)/$*
	@if $(PC_TB_GEN) --case $< --out $(PC_TB_CASES_DIR)/$* > $(PC_TB_BUILD)/gen/$*.log 2>&1 && \
	  [ -f $(PC_TB_CASES_DIR)/$*/meta.json ]; \
	then touch $@; else echo "generation of $* failed, see $(PC_TB_BUILD)/gen/$*.log"; fi

# Fields of a run name, inside a run's recipe
pc_case = $(word 1,$(subst @, ,$*))
pc_seed = $(word 2,$(subst @, ,$*))
pc_sink_forced = $(word 3,$(subst @, ,$*))
pc_sym_forced = $(word 4,$(subst @, ,$*))

pc_meta = $$($(PYTHON) -c "import json; m = json.load(open('$(PC_TB_CASES_DIR)/$(pc_case)/meta.json')); print($(1))" 2>/dev/null || echo $(2))
pc_cycle_limit = $(call pc_meta,int(m['cycle_limit']),0)
pc_sink = $(or $(pc_sink_forced),$(call pc_meta,m.get('sink_mode') or 'random',random))
pc_sym = $(or $(pc_sym_forced),$(call pc_meta,m.get('sym_mode') or 'paced',paced))

# A forced burst or random sink stretches the run, so its cycle limit grows.
pc_limit_factor = $(if $(or $(pc_sink_forced),$(pc_sym_forced)),3,1)

pc_power_reset = $(call pc_meta,int(m.get('power_reset_edges', 0)),0)

pc_run_args = +case_dir=$(PC_TB_CASES_DIR)/$(pc_case) +case=$(pc_case) +sink=$(pc_sink) \
	+sym=$(pc_sym) +seed=$(pc_seed) +cycle_limit=$$(( $(pc_cycle_limit) * $(pc_limit_factor) )) \
	+power_reset_edges=$(pc_power_reset) \
	$(if $(pc_sink_forced),,$(PC_TB_ARGS_$(pc_case))) $(PC_TB_DEFINES)

# One simulation from a random initial state. The run passes when the
# simulator exits 0 and the testbench printed its PASSED line. A case with
# synchronized commits runs again with the beta-step starts the run before
# recorded, until the starts it aims at are the ones it sees (at most
# PC_PLAN_PASSES runs), because the starts cannot be told ahead at the ports.
# pc_plan_loop(command that passes or fails, plan, record) leaves ok at 1 when
# the last run passed and run at the number of runs; another build of the
# testbench (coverage) can run its cases the same way.
PC_PLAN_PASSES ?= 4

pc_plan_loop = rm -f $(2) $(3); run=1; \
	while :; do \
	  ok=0; if $(1); then ok=1; fi; \
	  if [ ! -s $(3) ] || cmp -s $(2) $(3) || [ $$run -ge $(PC_PLAN_PASSES) ]; then break; fi; \
	  mv $(3) $(2); run=$$((run + 1)); \
	done

pc_plan_args = +beta_plan=$(1).plan +beta_record=$(1).record

$(PC_TB_BUILD)/runs/%.result: pc-tb-force | $(PC_TB_STAMPS)
	@mkdir -p $(@D)
	@$(call pc_plan_loop,[ -f $(PC_TB_BUILD)/gen/$(pc_case).stamp ] && \
	  $(call sim_cmd,$(PC_TB_FILELIST),$(PC_TB_TOP),$(pc_seed),$(SIM_RANDOM_INIT_OPT)$(pc_seed) $(SIM_STOP_AFTER_OPT) $(PC_TB_ERROR_LIMIT) $(pc_run_args) \
	    $(call pc_plan_args,$(@:.result=))) \
	  > $(@:.result=.log) 2>&1 && grep -q "case $(pc_case): PASSED" $(@:.result=.log),$(@:.result=.plan),$(@:.result=.record)); \
	if [ $$ok -eq 1 ]; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $*$$([ $$run -gt 1 ] && echo " ($$run runs to place the commits)")"$(if $(PC_FAIL_FAST),; grep -q PASS $@)

pc_judge = pass=0; fail=0; \
	for r in $(1); do \
	  if grep -q PASS $$r; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "failed: $$(basename $$r .result), see $${r%.result}.log"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

test-pc-top: $(PC_TB_RESULTS)
	@$(call pc_judge,$(PC_TB_RESULTS))
