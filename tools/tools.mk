# SIMULATION

SIM ?= poppy
SIM_HOOK_poppy = python3 tools/poppy_sim.py
SIM_HOOK = $(SIM_HOOK_$(SIM))

# ELABORATION IN SYNTHESIS

ELAB_CHECK = tools/elab_check.sh

# SYNTHESIS

SYNTH = tools/synth.sh

# EQUIVALENCE OF MUTANTS FROM RESET

EQUIV_RESET = tools/equiv_reset.sh

# COMMANDS THAT CI CHECKS FOR

TOOL_COMMANDS = poppy gatesyn eqcheck
