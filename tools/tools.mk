# Commands of the simulator, synthesis and the equivalence checker

POPPY ?= poppy
GATESYN ?= gatesyn

# Simulation
# cocotb reaches the simulator through its Icarus VPI library.
COCOTB_VPI = $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus)
SIM_FLAGS ?= --timescale 1ns/1ps

# Each test starts the design under test from a random two-state value in
# every register, so nothing may rely on the initial state.
# $(1) top module, $(2) module drawn at random, $(3) seed, $(4) sources
sim_command = $(POPPY) sim $(SIM_FLAGS) -vpi $(COCOTB_VPI) --top $(1) \
  --two-state=random:$(3) --two-state-module $(2) --seed $(3) $(4)

# Lines of a simulation log that report a failed assertion or $$error
sim_errors = grep -E -A1 '^(ERROR|FATAL)' $(1) | head -40

# Elaboration check
ELAB_FLAGS ?= --rules chip --no-latches
ELAB_BLACKBOX ?=

# $(1) top module, $(2) file list
elab_command = $(GATESYN) lint --top $(1) $(ELAB_FLAGS) $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(2)

# Every warning counts as a finding
elab_findings = grep -E '^(Warning|ERROR)' $(1)

# Synthesis
SYNTH_FLAGS ?= --same-polarity --threads 4
# $(1) top module, $(2) file list, $(3) constraints, $(4) output folder
synth_command = $(GATESYN) --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) \
  $(addprefix --dont-use ,$(SYNTH_DONT_USE)) --sdc $(3) $(SYNTH_FLAGS) \
  --stat $(4)/cells.txt -o $(4)/netlist.v -f $(2)

# A run that meets the clock says so in its summary line
synth_met = grep -E 'FLOW-040.*clock of [0-9]+ ps is met' $(1)
