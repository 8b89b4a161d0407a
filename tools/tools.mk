# Commands of the simulator, synthesis and the equivalence checker

POPPY ?= poppy
GATESYN ?= gatesyn

# Simulation
# cocotb reaches the simulator through its Icarus VPI library.
COCOTB_VPI = $(call cocotb_config,COCOTB_VPI,--lib-name-path vpi icarus)
SIM_FLAGS ?= --timescale 1ns/1ps

# Each test starts the design under test from a random two-state value in
# every register, so nothing may rely on the initial state.
# $(1) top module, $(2) module drawn at random, $(3) seed, $(4) sources
sim_command = $(POPPY) sim $(SIM_FLAGS) $(sim_stop) -vpi $(COCOTB_VPI) --top $(1) \
  --two-state=random:$(3) --two-state-module $(2) --seed $(3) $(4)

# With SIM_FIRST_ERROR=1 the first failed assertion or $$error ends the run. The mutant runs
# set it, so that a checker's kill does not wait for the rest of a long test.
SIM_FIRST_ERROR ?= 0
sim_stop = $(if $(filter 1,$(SIM_FIRST_ERROR)),--stop-after-errors 1)

# Lines of a simulation log that report a failed assertion or $$error
sim_errors = grep -E -A1 '^(ERROR|FATAL)' $(1) | head -40

# A gate-level run starts in four states, so every register is unknown until reset,
# and leaves the cells' timing paths and checks out.
# $(1) top module, $(2) sources
gls_command = $(POPPY) sim $(SIM_FLAGS) -vpi $(COCOTB_VPI) --top $(1) -nospecify $(2)

# A long gate-level test runs on the simulator's compiled two-state model of the netlist, whose
# registers start from random values, because the four-state run takes about a fifth of a CPU
# second a clock on the front end's netlist.
# $(1) top module, $(2) model folder, $(3) sources and cocotb's harness, $(4) linker options
gls_model_command = $(POPPY) verilate -cc --exe -Mdir $(2) --top-module $(1) --x-initial unique \
  --x-assign unique -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --vpi --public-flat-rw \
  --prefix Vtop -o Vtop -LDFLAGS "$(4)" $(3) \
  && $(MAKE) --no-print-directory -C $(2) -f Vtop.mk OPT_FAST=-O1
# $(1) model folder
gls_model_run = $(1)/Vtop +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Elaboration check
ELAB_FLAGS ?= --rules chip --no-latches
ELAB_BLACKBOX ?=

# $(1) top module, $(2) file list
elab_command = $(GATESYN) lint --top $(1) $(ELAB_FLAGS) $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(2)

# Every warning counts as a finding
elab_findings = grep -E '^(Warning|ERROR)' $(1)

# Synthesis
SYNTH_THREADS ?= 4
# $(1) top module, $(2) file list, $(3) constraints, $(4) output folder, $(5) modules kept whole
synth_command = ( SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_LIBS="$(SYNTH_LIBS)" \
  SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYNTH_MACROS="$(SYNTH_MACROS)" \
  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
  $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) "$(5)" \
  && SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
  $(GATESYN) tools/paths.tcl $(1) $(4)/netlist_flat.v $(3) $(4) )

# Tables of cells, slack and flop arrays for each unit, from the reports of a run
# $(1) output folder of the run, $(2) instance=module pairs, comma separated
synth_tables = ( $(PYTHON) tools/synth_tables.py $(1) --instances $(2) > $(1)/tables.rst )

# A run that meets the clock says so in its summary line
synth_met = grep -E 'FLOW-040.*clock of [0-9]+ ps is met' $(1)

# Layout runs the stock flow with the router's own executable in place of openroad
LAYPNR ?= laypnr
LAYOUT_EXE = $(shell command -v $(LAYPNR))

# Equivalence of a netlist with its RTL
# $(1) top module, $(2) file list, $(3) netlist, $(4) stages of its synthesis, $(5) work folder
equiv_command = SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
  SYNTH_MACROS="$(SYNTH_MACROS)" EQUIV_THREADS=$(SYNTH_THREADS) \
  sh tools/equiv.sh $(1) $(2) $(3) $(4) $(5)
