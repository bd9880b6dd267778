# Gate-level simulation of the synthesized central and estimator netlists in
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
