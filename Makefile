# Bronzite-IBDFE build and test entry points
include tools/tools.mk
include syn/synth.mk
include syn/pnr/units.mk
include tools/pnr.mk

PYTHON ?= python3
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang

BUILDS := central distributed

.PHONY: all lint test elab clean lint-estimator elab-estimator lint-precoder elab-precoder

all: lint test elab

# Lint: Verilator and slang on each shipped build and the estimator
lint: $(addprefix lint-,$(BUILDS)) lint-estimator lint-precoder

lint-%:
	$(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/$*.f --top-module bz_$*_top
	$(SLANG) -q -Irtl/include -f rtl/$*.f --top bz_$*_top

# Elaboration: the synthesis reader refuses latches, loops, undriven and
# multiply driven nets
elab: $(addprefix elab-,$(BUILDS)) elab-estimator elab-precoder

elab-%:
	$(SYNTH_LINT) --top bz_$*_top -f rtl/$*.f

# The channel estimator, a block of its own with top bz_ce_top
lint-estimator:
	$(VERILATOR) --lint-only -Wall -f rtl/estimator.f --top-module bz_ce_top
	$(SLANG) -q -f rtl/estimator.f --top bz_ce_top

elab-estimator:
	$(SYNTH_LINT) --top bz_ce_top -f rtl/estimator.f

# The downlink precoder, a block of its own with top bz_pc_top
lint-precoder:
	$(VERILATOR) --lint-only -Wall -f rtl/precoder.f --top-module bz_pc_top
	$(SLANG) -q -f rtl/precoder.f --top bz_pc_top

elab-precoder:
	$(SYNTH_LINT) --top bz_pc_top -f rtl/precoder.f

# Self-checking tests: model, unit testbenches, top level
TEST_TARGETS := test-model test-solver test-scal test-xform test-top test-dist test-ce-model test-ce-top test-ce-chain test-pc-model test-pc-top test-pc-chain
test: $(TEST_TARGETS)

include dv/model/model.mk
include dv/model/dist.mk
include dv/ce_model/model.mk
include dv/unit/solver/unit.mk
include dv/unit/scal/unit.mk
include dv/unit/xform/unit.mk
include dv/unit/ce_fft/unit.mk
include dv/unit/pc_load/unit.mk
include dv/unit/pc_inv/unit.mk
include dv/unit/pc_pow/unit.mk
include dv/unit/pc_sym/unit.mk
include dv/tb/tb.mk
include dv/ce_tb/tb.mk
include dv/ce_tb/perf.mk
include dv/ce_chain/chain.mk
include dv/pc_model/model.mk
include dv/pc_tb/tb.mk
include dv/pc_tb/perf.mk
include dv/pc_chain/chain.mk
include tools/gl.mk
include dv/tb_dist/tb.mk
include dv/perf/perf.mk
include dv/formal/formal.mk
include dv/formal/ce_formal.mk
include dv/formal/pc_formal.mk
include dv/cov/cov.mk
include dv/cov/ce_cov.mk
include dv/cov/pc_cov.mk

# The estimator's coverage runs before the detector's report is judged
coverage: | coverage-ce coverage-pc

# A quick subset of the top-level runs, for the mutants
QUICK_RUNS := smoke@random@1 smoke@random@1@short2 mixed@random@1 multipass@freeze@3 \
	mod_n128@random@1 slot_switch@random@6@reset mask_zero@random@1 err_desc@random@1 \
	err_ant_tlast@random@1 err_ant_tags@random@1 err_chn_length@random@1 err_chn_ahead@random@1

.PHONY: test-top-quick
test-top-quick:
	$(MAKE) test-top TOP_RUNS="$(QUICK_RUNS)"

# A quick subset of the estimator's top-level runs, for its mutants
CE_QUICK_RUNS := smoke@1 fields@1 threshold@1 est_sat@1 weak_user@1 delay_edge@1 \
	back_to_back@1 sink_hold@1 status_full@1 desc_refused@1 reset_mid@1 \
	pil_early_tlast@1 pil_missing_tlast@1 pil_b_without_a@1 pil_a_again@1 \
	pil_block2@1 pil_tag_behind@1 pil_tag_ahead@1 pil_skip_bad_a@1 random_1@1 \
	reset_short_1@1 reset_short_2@1

.PHONY: test-ce-quick
test-ce-quick:
	$(MAKE) test-ce-top CE_RUNS="$(CE_QUICK_RUNS)" CE_FAIL_FAST=1

# A quick subset of the precoder's top-level runs, for its mutants
PC_QUICK_RUNS := every_n@1 mask_change@1 alpha_zero@1 limits_close@1 limits_commit@1 chn_short@1 \
	chn_tags@1 sym_blocks@1 sym_tags@1 early_end_held@1 status_full@1 desc_refused@1 regs@1 \
	reset_mid@1 out_sat@1 mixed@1 chn_ahead_4@1 chn_ahead_5@1 chn_ahead_6@1 reset_short_1@1 reset_short_2@1

.PHONY: test-pc-quick
test-pc-quick:
	$(MAKE) test-pc-top PC_RUNS="$(PC_QUICK_RUNS)" PC_FAIL_FAST=1

# The estimator's and the precoder's proofs run with the detector's
formal: formal-ce formal-pc

# Mutants: deliberate one-line test bugs, each applied to a copy of the tree
MUTANT_UNITS ?= ctrl chan mf seq solver xform demap comb
MUTANT_JOBS ?= $(shell nproc)

# The estimator's own table, dv/mutants/ce_mutants.tsv
CE_MUTANT_UNITS ?= ctrl in idft noise dft out fft

# The precoder's own table, dv/mutants/pc_mutants.tsv
PC_MUTANT_UNITS ?= ctrl load inv pow sym ant

.PHONY: mutants mutants-detector mutants-estimator mutants-precoder
mutants: mutants-detector mutants-estimator mutants-precoder

mutants-detector:
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS)

mutants-estimator:
	$(PYTHON) scripts/mutants.py run --block estimator --units $(CE_MUTANT_UNITS) --jobs $(MUTANT_JOBS)

mutants-precoder:
	$(PYTHON) scripts/mutants.py run --block precoder --units $(PC_MUTANT_UNITS) --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
