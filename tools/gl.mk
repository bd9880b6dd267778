# Gate-level simulation of the synthesized central, estimator and precoder netlists in
# Poppy, with the ASAP7 cell models and our macro models, timing checks off

GL_BUILD := $(BUILD)/gl
GL_CELLS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v
GL_NETLIST ?= $(SYN_NETLIST)
GL_SIM = $(SIM_RUN) -nospecify $(foreach f,$(GL_CELLS),-v $(f)) -f dv/gl/gl.f $(GL_NETLIST)
GL_SMOKE_SEED ?= 1

.PHONY: gl gl-smoke gl-reset

gl: gl-reset gl-smoke

# From X: no random start state
gl-reset: $(GL_NETLIST)
	@mkdir -p $(GL_BUILD)
	@if $(PNR_TIME) $(GL_SIM) dv/gl/bz_gl_reset_tb.sv $(SIM_TOP_OPT) bz_gl_reset_tb \
	  > $(GL_BUILD)/reset.log 2>&1 && grep -q "reset from X: PASSED" $(GL_BUILD)/reset.log; \
	then echo "PASS gl-reset"; else grep "\[gl\]" $(GL_BUILD)/reset.log; echo "FAIL gl-reset"; exit 1; fi

# The smoke case against the model. It starts from X too: the random start
# state of --two-state took over 11 GB on the full netlist.
GL_SMOKE_ARGS = +case_dir=$(TB_CASES_DIR)/smoke +case=smoke +sink=random +seed=$(GL_SMOKE_SEED) \
	+cycle_limit=$$($(PYTHON) -c "import json; print(int(json.load(open('$(TB_CASES_DIR)/smoke/meta.json')).get('cycle_limit', 0)))")

gl-smoke: $(GL_NETLIST) $(TB_BUILD)/gen/smoke.stamp
	@mkdir -p $(GL_BUILD)
	@if $(PNR_TIME) $(GL_SIM) +incdir+rtl/include -f dv/gl/tb.f $(SIM_TOP_OPT) $(TB_TOP) \
	  $(SIM_SEED_OPT) $(GL_SMOKE_SEED) $(GL_SMOKE_ARGS) \
	  > $(GL_BUILD)/smoke.log 2>&1 && grep -q "case smoke: PASSED" $(GL_BUILD)/smoke.log; \
	then echo "PASS gl-smoke"; else tail -n 20 $(GL_BUILD)/smoke.log; echo "FAIL gl-smoke"; exit 1; fi

# The estimator's netlist (make synth-estimator) through its own reset from X
# and the smoke case of its top-level testbench, with the same cell models
GL_CE_NETLIST ?= $(SYN_CE_NETLIST)
GL_CE_SIM = $(SIM_RUN) -nospecify $(foreach f,$(GL_CELLS),-v $(f)) -f dv/gl/gl.f $(GL_CE_NETLIST)
GL_CE_SMOKE_META = $(CE_TB_CASES_DIR)/smoke/meta.json
GL_CE_SMOKE_ARGS = +case_dir=$(CE_TB_CASES_DIR)/smoke +case=smoke +seed=$(GL_SMOKE_SEED) \
	+sink=$$($(PYTHON) -c "import json; m = json.load(open('$(GL_CE_SMOKE_META)')); print(m.get('sink') or m.get('sink_mode') or 'random')") \
	+cycle_limit=$$($(PYTHON) -c "import json; print(int(json.load(open('$(GL_CE_SMOKE_META)'))['cycle_limit']))") \
	$(CE_TB_ARGS_smoke)

.PHONY: gl-ce-reset gl-ce-smoke

gl: gl-ce-reset gl-ce-smoke

gl-ce-reset: $(GL_CE_NETLIST)
	@mkdir -p $(GL_BUILD)
	@if $(PNR_TIME) $(GL_CE_SIM) dv/gl/bz_gl_ce_reset_tb.sv $(SIM_TOP_OPT) bz_gl_ce_reset_tb \
	  > $(GL_BUILD)/ce_reset.log 2>&1 && grep -q "reset from X: PASSED" $(GL_BUILD)/ce_reset.log; \
	then echo "PASS gl-ce-reset"; else grep "\[gl\]" $(GL_BUILD)/ce_reset.log; echo "FAIL gl-ce-reset"; exit 1; fi

gl-ce-smoke: $(GL_CE_NETLIST) $(CE_TB_BUILD)/gen/smoke.stamp
	@mkdir -p $(GL_BUILD)
	@if $(PNR_TIME) $(GL_CE_SIM) -f dv/gl/ce_tb.f $(SIM_TOP_OPT) $(CE_TB_TOP) \
	  $(SIM_SEED_OPT) $(GL_SMOKE_SEED) $(GL_CE_SMOKE_ARGS) \
	  > $(GL_BUILD)/ce_smoke.log 2>&1 && grep -q "case smoke: PASSED" $(GL_BUILD)/ce_smoke.log; \
	then echo "PASS gl-ce-smoke"; else tail -n 20 $(GL_BUILD)/ce_smoke.log; echo "FAIL gl-ce-smoke"; exit 1; fi

# The precoder's netlist (make synth-precoder) from X, and one slot at N = 64
# with one block through its top-level testbench. The unit checkers and cover
# points bind to internal nets of the RTL, so this run binds the port checker
# alone. Another case of the testbench can be given, for example
# GL_PC_SMOKE_CASE=dv/tests/cases/pc/every_n.json.
GL_PC_NETLIST ?= $(SYN_PC_NETLIST)
GL_PC_SIM = $(SIM_RUN) -nospecify $(foreach f,$(GL_CELLS),-v $(f)) -f dv/gl/gl.f $(GL_PC_NETLIST)
GL_PC_SMOKE_CASE ?= dv/gl/pc_smoke.json
GL_PC_SMOKE_NAME = gl_$(basename $(notdir $(GL_PC_SMOKE_CASE)))
GL_PC_CASE_DIR = $(PC_TB_CASES_DIR)/$(GL_PC_SMOKE_NAME)
GL_PC_SMOKE_META = $(GL_PC_CASE_DIR)/meta.json
GL_PC_SMOKE_ARGS = +case_dir=$(GL_PC_CASE_DIR) +case=$(GL_PC_SMOKE_NAME) +seed=$(GL_SMOKE_SEED) \
	+sink=$$($(PYTHON) -c "import json; print(json.load(open('$(GL_PC_SMOKE_META)')).get('sink_mode') or 'random')") \
	+sym=$$($(PYTHON) -c "import json; print(json.load(open('$(GL_PC_SMOKE_META)')).get('sym_mode') or 'paced')") \
	+cycle_limit=$$($(PYTHON) -c "import json; print(int(json.load(open('$(GL_PC_SMOKE_META)'))['cycle_limit']))")

.PHONY: gl-pc-reset gl-pc-smoke

gl: gl-pc-reset gl-pc-smoke

$(GL_PC_SMOKE_META): $(GL_PC_SMOKE_CASE) $(PC_TB_MODEL_SRC)
	rm -rf $(@D)
	mkdir -p $(@D) $(GL_BUILD)
	$(PC_TB_GEN) --case $< --out $(@D) > $(GL_BUILD)/$(GL_PC_SMOKE_NAME)_gen.log 2>&1 \
	  || { tail -n 20 $(GL_BUILD)/$(GL_PC_SMOKE_NAME)_gen.log; rm -f $@; exit 1; }

gl-pc-reset: $(GL_PC_NETLIST)
	@mkdir -p $(GL_BUILD)
	@if $(PNR_TIME) $(GL_PC_SIM) dv/gl/bz_gl_pc_reset_tb.sv $(SIM_TOP_OPT) bz_gl_pc_reset_tb \
	  > $(GL_BUILD)/pc_reset.log 2>&1 && grep -q "reset from X: PASSED" $(GL_BUILD)/pc_reset.log; \
	then echo "PASS gl-pc-reset"; else grep "\[gl\]" $(GL_BUILD)/pc_reset.log; echo "FAIL gl-pc-reset"; exit 1; fi

gl-pc-smoke: $(GL_PC_NETLIST) $(GL_PC_SMOKE_META)
	@mkdir -p $(GL_BUILD)
	@if $(PNR_TIME) $(GL_PC_SIM) -f dv/gl/pc_tb.f $(SIM_TOP_OPT) $(PC_TB_TOP) \
	  $(SIM_SEED_OPT) $(GL_SMOKE_SEED) $(GL_PC_SMOKE_ARGS) \
	  > $(GL_BUILD)/$(GL_PC_SMOKE_NAME).log 2>&1 && grep -q "case $(GL_PC_SMOKE_NAME): PASSED" $(GL_BUILD)/$(GL_PC_SMOKE_NAME).log; \
	then echo "PASS gl-pc-smoke $(GL_PC_SMOKE_NAME)"; else tail -n 20 $(GL_BUILD)/$(GL_PC_SMOKE_NAME).log; echo "FAIL gl-pc-smoke $(GL_PC_SMOKE_NAME)"; exit 1; fi
