# SIMULATION

SIM ?= poppy
SIM_HOOK_poppy = python3 tools/poppy_sim.py
SIM_HOOK = $(SIM_HOOK_$(SIM))

# ELABORATION IN SYNTHESIS

ELAB_CHECK = tools/elab_check.sh

# SYNTHESIS

SYNTH = tools/synth.sh

# LAYOUT
# The stock flow runs on the router, which takes OpenROAD's commands.
FLOW_HOME ?= /opt/orfs/flow
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr)

# EQUIVALENCE AND GATE LEVEL

EQUIV = tools/equiv.sh
GATE_SIM = tools/gate_sim.sh

# EQUIVALENCE OF MUTANTS FROM RESET

EQUIV_RESET = tools/equiv_reset.sh

# COMMANDS THAT CI CHECKS FOR

TOOL_COMMANDS = poppy gatesyn eqcheck
