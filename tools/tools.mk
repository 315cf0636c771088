# Tool commands for the Makefile

# Simulator
# One simulation thread a run: parallel runs of the test list use the cores,
# and a lone top-level run was faster single-threaded too
SIM_RUN ?= poppy sim --threads 1
# Compiled images, a folder for each runner worker, deleted after their last
# queued test unless KEEP_INTERMEDIATE=1
SIM_CACHE ?= --cache $(abspath $(BUILD))/sim-cache/{worker}
SIM_RANDOM_STATE ?= --two-state=random:{seed} --two-state-module {module}
# End a run at its first error, for the deliberate faults
SIM_STOP_AT_FAILURE ?= --stop-after-errors 1

# Whole-design read for latches, loops, undriven and multiply driven nets
ELAB_CHECK ?= gatesyn lint --rules chip --no-latches --portable

# Lint
VERILATOR ?= verilator
SLANG ?= slang

# Synthesis and timing: $(call SYNTH_RUN,top,folder,parameters)
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT ?= medium
SYNTH_MEMORY_LIMIT ?= 4096
# Buffer signals that reach 8 or more register or macro data pins. Without
# this the reports time such nets unbuffered, hundreds of ps late, although
# layout repairs them.
SYNTH_FIGURES ?= pin_trees 8
# Steps of modules whose text, settings and port times are unchanged are
# taken from here, which gives the same netlist in less time
SYNTH_CACHE ?= $(abspath $(BUILD))/synth-cache
SYNTH_RUN = gatesyn tools/synth.tcl -top $(1) -out $(2) -params "$(3)" \
  -defines "$(SYNTH_DEFINES)" -list $(SYNTH_LIST) -sdc $(SYNTH_SDC) \
  -libs "$(SYNTH_LIBS)" -macro_libs "$(SYNTH_MACRO_LIBS)" -lefs "$(SYNTH_LEFS)" \
  -dont_use "$(SYNTH_DONT_USE)" -figures "$(SYNTH_FIGURES)" \
  -memory_limit $(SYNTH_MEMORY_LIMIT) -threads $(SYNTH_THREADS) \
  -effort $(SYNTH_EFFORT) -cache "$(SYNTH_CACHE)"

# Gate-level simulation of a netlist from unknown values, with the cells'
# delay paths and timing checks off
GATE_SIM_RUN ?= poppy sim --threads 1 -nospecify
GATE_SIM_LIBRARY = $(foreach file,$(1),-v $(file))
