# Solver and reciprocal unit tests, and lint of the solver RTL

SOLVER_TEST_DIR := $(BUILD)/solver-test
SOLVER_SEED ?= 1
SOLVER_RTL_F := rtl/common/bz_recip_table.v rtl/common/bz_recip.v rtl/common/bz_mul.v rtl/common/bz_cmul.v $(filter %.v,$(shell cat rtl/solver/files.f))

.PHONY: test-solver lint-solver

test: test-solver
lint: lint-solver

test-solver:
	mkdir -p $(SOLVER_TEST_DIR)
	PYTHONPATH=dv/model $(PYTHON) dv/unit/solver/gen_recip_vectors.py --out $(SOLVER_TEST_DIR) --seed $(SOLVER_SEED)
	PYTHONPATH=dv/model $(PYTHON) dv/unit/solver/gen_solver_vectors.py --out $(SOLVER_TEST_DIR) --seed $(SOLVER_SEED)
	$(call sim_cmd,dv/unit/solver/recip_tb.f,bz_recip_tb,$(SOLVER_SEED),+VEC=$(SOLVER_TEST_DIR))
	$(call sim_cmd,dv/unit/solver/tb.f,bz_solver_tb,$(SOLVER_SEED),+VEC=$(SOLVER_TEST_DIR))
	$(call sim_cmd,dv/unit/solver/tb.f,bz_solver_tb,$(SOLVER_SEED),$(SIM_RANDOM_INIT_OPT)$(SOLVER_SEED) +VEC=$(SOLVER_TEST_DIR))

lint-solver:
	$(VERILATOR) --lint-only -Wall -Irtl/include -Irtl/common -Irtl/solver --top-module bz_solver $(SOLVER_RTL_F)
	$(SLANG) -Irtl/include -Irtl/common -Irtl/solver --top bz_solver $(SOLVER_RTL_F)
