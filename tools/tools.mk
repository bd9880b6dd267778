# Commands of the proprietary tools, kept here so that the rest of the project
# names only the step (simulation, synthesis, layout, equivalence).

# Simulator: compiles and runs in one call, exits 1 on $error or a failed assertion
SIM ?= poppy
SIM_RUN = $(SIM) sim
SIM_SEED_OPT = --seed
SIM_TOP_OPT = --top
SIM_RANDOM_INIT_OPT = --two-state=random:
SIM_LINT = $(SIM) sim --lint-only
# Ends a run at the Nth error, so that a broken run does not write a log of
# millions of lines
SIM_STOP_AFTER_OPT = --stop-after-errors

# Start of every error line in the simulator's log: $error, $fatal and failed
# assertions
SIM_ERROR_RE = ^(ERROR|FATAL):

# sim_cmd(file list, top, seed, extra options)
sim_cmd = $(SIM_RUN) +incdir+rtl/include -f $(1) $(SIM_TOP_OPT) $(2) $(SIM_SEED_OPT) $(3) $(4)

# Synthesis
SYNTH ?= gatesyn
SYNTH_LINT = $(SYNTH) lint --rules chip --no-latches
SYNTH_SCRIPT = tools/synth.tcl
SYNTH_RUN = $(SYNTH) $(SYNTH_SCRIPT)

# Place and route, equivalence
PNR ?= laypnr
EQUIV ?= eqcheck

# Checks a synthesis run (no SDC line skipped, every data-pin report present
# and parsed) and prints its data-pin setup figures
SYNTH_CHECK = $(PYTHON) tools/synth_check.py
