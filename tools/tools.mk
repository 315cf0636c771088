# Tool commands for the Makefile

# Simulator
SIM_RUN ?= poppy sim
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# Whole-design read for latches, loops, undriven and multiply driven nets
ELAB_CHECK ?= gatesyn lint --rules chip --no-latches --portable

# Lint
VERILATOR ?= verilator
SLANG ?= slang
