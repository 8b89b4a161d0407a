# Murray-MFB lint, tests, elaboration, mutants and proofs

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

PYTHON ?= python3
BUILD ?= build
SUMMARY ?= $(BUILD)/summary
TOP := mfb_top
VRB_TOP := mfb_vrb
FDMT_TOP := mfb_fdmt
BUILDS := small large
SEED ?= 1
TEST_TIMEOUT ?= 1200
RUN_VERILATOR ?= 1
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

RESULTS := $(PYTHON) dv/check_results.py
KNOWN_FAILURES := dv/known_failures.txt
SVA_LIST := $(wildcard dv/sva/sva.f)
VRB_SVA_LIST := dv/sva/vrb_sva.f
FDMT_SVA_LIST := dv/sva/fdmt_sva.f
LINT_WAIVERS := rtl/mfb_lint.vlt
COVERAGE_WAIVERS := dv/coverage.vlt

# Tests register themselves in a test.mk beside their sources
TESTS :=
include $(sort $(wildcard dv/*/test.mk dv/*/*/test.mk dv/*/*/*/test.mk))
include $(wildcard dv/formal/*.mk dv/coverage/*.mk dv/tb/measure.mk)
include tools/tools.mk

.PHONY: all ci lint test elab mutants coverage synth pnr gls gls-vrb gls-fdmt formal model clean
.DEFAULT_GOAL := ci

# Check lists. The ring-buffer controller and the FDMT front end are further tops, and their lint
# and elaboration entries carry vrb- or fdmt- before the build (lint-slang-vrb-small, elab-fdmt-large).
CHECK_BUILDS := $(BUILDS) $(addprefix vrb-,$(BUILDS)) $(addprefix fdmt-,$(BUILDS))
LINT_CHECKS := $(foreach b,$(CHECK_BUILDS),lint-verilator-$(b) lint-slang-$(b)) lint-format
TEST_CHECKS = $(MODEL_CHECKS) $(SIM_CHECKS) $(VERILATOR_CHECKS)
ELAB_CHECKS := $(addprefix elab-,$(CHECK_BUILDS))
MUTANT_CHECKS = $(addprefix mutant-,$(shell $(PYTHON) dv/mutants/run.py --list-enabled))

# Top module and file list of a lint or elaboration entry
# $(1) build, or vrb- or fdmt- and the build
check_top = $(if $(filter vrb-%,$(1)),$(VRB_TOP),$(if $(filter fdmt-%,$(1)),$(FDMT_TOP),$(TOP)))
check_list = rtl/mfb_$(subst -,_,$(1)).f

# Run a set of checks to the end, then print their outcomes and totals.
# $(1) checks, $(2) make arguments, $(3) report options
define run_checks
	@mkdir -p $(SUMMARY)
	@rm -f $(patsubst %,$(SUMMARY)/%.*,$(1))
	-@$(MAKE) --no-print-directory -k $(1) $(2)
	@$(RESULTS) report $(3) $(patsubst %,$(SUMMARY)/%.tsv,$(1))
endef

# Every unit runs at the top level, so CI also proves the formal jobs and measures coverage.
# Each Verilator model is built and then runs its tests inside one entry (ci-model-MODEL), so that
# its tests start as soon as it is ready and no test waits for a model as a prerequisite. A
# parallel make passes over its goals in order and comes back to a goal that was waiting for a
# prerequisite only after starting all the others, so such a test would start near the end of the
# run. The models build beside the simulator entries, lint, proofs and mutants, the large build's
# top first because its model takes longest, and the other entries that take longest start
# early, so that the cores stay busy to the end (doc/verification.rst gives the times behind
# this order).
CI_LONGEST := ci-model-$(TOP)-large ci-model-$(TOP)-small ci-model-$(FDMT_TOP)-% \
  sim-fdmt_large.% sim-top_toa_large.% sim-top_measure.test_tau_lists mutant-m58 sim-model sim-top_coin_large.% \
  formal-mfb_fdmt_sum_raw% sim-fdmt_system.% mutant-m56 \
  sim-top_measure.% sim-top_large.% formal-mfb_ctx_raw formal-mfb_vrb_rd_items% formal-mfb_vrb_rd_reuse% \
  formal-mfb_vrb_wr_tag formal-mfb_coin_% ci-model-% formal-mfb_oem_sort32 formal-mfb_peak_div sim-unit_fir_large \
  sim-top_% sim-fdmt_% sim-review_%
CI_CHECKS = $(LINT_CHECKS) $(SIM_CHECKS) $(VERILATOR_CHECKS) $(ELAB_CHECKS) $(MUTANT_CHECKS) \
  $(FORMAL_CHECKS) $(COVERAGE_CHECKS)
CI_MODELS = $(patsubst verilate-%,ci-model-%,$(MODEL_CHECKS))
CI_ENTRIES = $(CI_MODELS) $(filter-out $(VERILATOR_CHECKS),$(CI_CHECKS))
CI_ORDER = $(call uniq,$(foreach entry,$(CI_LONGEST),$(filter $(entry),$(CI_ENTRIES))) $(CI_ENTRIES))
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))

ci:
	@mkdir -p $(SUMMARY)
	@rm -f $(patsubst %,$(SUMMARY)/%.*,$(MODEL_CHECKS) $(CI_CHECKS))
	-@$(MAKE) --no-print-directory -k $(CI_ORDER) VERILATOR_COVERAGE=1 CI_RUN=1
	@$(RESULTS) report --mutants $(patsubst %,$(SUMMARY)/%.tsv,$(MODEL_CHECKS) $(CI_CHECKS))

lint:
	$(call run_checks,$(LINT_CHECKS))

test:
	$(call run_checks,$(TEST_CHECKS))

elab:
	$(call run_checks,$(ELAB_CHECKS))

mutants:
	$(call run_checks,$(MUTANT_CHECKS),,--mutants)

# Lint
lint-verilator-%:
	@$(entry_start)
	@mkdir -p $(BUILD)/lint $(SUMMARY)
	@echo "lint $* (Verilator)"
	@if $(VERILATOR) --lint-only -Wall --top-module $(call check_top,$*) $(LINT_WAIVERS) \
	    -f $(call check_list,$*) \
	    > $(BUILD)/lint/verilator-$*.log 2>&1; then status=pass; else status=fail; fi; \
	  $(RESULTS) record --name lint.verilator.$* --status $$status \
	    --log $(BUILD)/lint/verilator-$*.log --out $(SUMMARY)/$@.tsv

lint-slang-%:
	@$(entry_start)
	@mkdir -p $(BUILD)/lint $(SUMMARY)
	@echo "lint $* (slang)"
	@if $(SLANG) --top $(call check_top,$*) -Werror -f $(call check_list,$*) \
	    > $(BUILD)/lint/slang-$*.log 2>&1; then status=pass; else status=fail; fi; \
	  $(RESULTS) record --name lint.slang.$* --status $$status \
	    --log $(BUILD)/lint/slang-$*.log --out $(SUMMARY)/$@.tsv

# A file that the formatter would change fails
lint-format:
	@$(entry_start)
	@mkdir -p $(BUILD)/lint $(SUMMARY)
	@echo "lint format (Verible)"
	@status=pass; : > $(BUILD)/lint/format.log; \
	  for file in $(wildcard rtl/*.v); do \
	    if ! $(VERIBLE_FORMAT) --verify $$file >> $(BUILD)/lint/format.log 2>&1; then \
	      echo "$$file would be reformatted" >> $(BUILD)/lint/format.log; status=fail; \
	    fi; \
	  done; \
	  $(if $(wildcard rtl/*.v),,status=fail; echo "no RTL found" >> $(BUILD)/lint/format.log;) \
	  $(RESULTS) record --name lint.format --status $$status \
	    --log $(BUILD)/lint/format.log --out $(SUMMARY)/$@.tsv

# Elaboration
elab-%:
	@$(entry_start)
	@mkdir -p $(BUILD)/elab $(SUMMARY)
	@echo "elab $*"
	@$(call elab_command,$(call check_top,$*),$(call check_list,$*)) \
	    > $(BUILD)/elab/$*.log 2>&1; result=$$?; \
	  if [ $$result -eq 0 ] && ! $(call elab_findings,$(BUILD)/elab/$*.log) > /dev/null; \
	  then status=pass; else status=fail; fi; \
	  $(RESULTS) record --name elab.$* --status $$status \
	    --log $(BUILD)/elab/$*.log --out $(SUMMARY)/$@.tsv

# Tests
# Every registered test is an entry on the simulator (sim-NAME) and, with _VERILATOR := 1, an
# entry on a Verilator model (verilator-NAME). A split test runs one entry per cocotb test
# (sim-NAME.CASE), so that a long test spreads over the cores, and _VERILATOR_CASES limits its
# Verilator run to the cases named. make test-NAME runs all of them.
# Every entry's recipe names these, so each is asked of cocotb once per make, where first used,
# rather than once for every entry
# $(1) variable, $(2) option of cocotb's configuration command
cocotb_config = $(eval $(1) := $$(shell $(PYTHON) -m cocotb_tools.config $(2)))$($(1))
COCOTB_LIBPYTHON = $(call cocotb_config,COCOTB_LIBPYTHON,--libpython)
COCOTB_ENTRY = $(call cocotb_config,COCOTB_ENTRY,--pygpi-entry-point)
COCOTB_LIB_DIR = $(call cocotb_config,COCOTB_LIB_DIR,--lib-dir)
COCOTB_SHARE = $(call cocotb_config,COCOTB_SHARE,--share)
COCOTB_PYTHON_BIN = $(call cocotb_config,COCOTB_PYTHON_BIN,--python-bin)

# Entry names, and the test and case of an entry. A test with _SPLIT := 1 gets one entry for
# every cocotb test in its modules, read from the modules themselves so that a new one is never
# left out.
# $(1) test name, or entry stem
comma := ,
module_cases = $(shell awk '/^@cocotb\.test/ { pending = 1; next } /^@/ { next } \
  pending && /^async def / { sub(/^async def /, ""); sub(/[^A-Za-z0-9_].*/, ""); print } { pending = 0 }' \
  $(patsubst %,$($(1)_DIR)/%.py,$(subst $(comma), ,$($(1)_MODULE))))
sim_stems = $(if $(filter 1,$($(1)_SPLIT)),$(or $(addprefix $(1).,$(call module_cases,$(1))),$(1)),$(1))
verilator_stems = $(if $(filter 1,$($(1)_VERILATOR)),$(if \
  $($(1)_VERILATOR_CASES),$(addprefix $(1).,$($(1)_VERILATOR_CASES)),$(call sim_stems,$(1))))
test_of = $(firstword $(subst ., ,$(1)))
case_of = $(word 2,$(subst ., ,$(1)))

# cocotb rewrites the assertions of every module it imports after the test's, numpy's and scipy's
# included, for the messages of failed asserts. That cost about six CPU seconds a test, so only the
# project's own modules are rewritten.
# $(1) entry stem, $(2) results file
cocotb_env = PYGPI_PYTHON_BIN=$(COCOTB_PYTHON_BIN) \
  GPI_USERS="$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)" COCOTB_REWRITE_ASSERTION_FILES='dv/*.py' \
  COCOTB_TEST_MODULES=$($(call test_of,$(1))_MODULE) COCOTB_TOPLEVEL=$($(call test_of,$(1))_TOP) \
  $(if $(call case_of,$(1)),COCOTB_TEST_FILTER='\.$(call case_of,$(1))$$') \
  COCOTB_RESULTS_FILE=$(2) COCOTB_RANDOM_SEED=$(SEED) \
  PYTHONPATH=$(CURDIR)/dv/model:$(CURDIR)/$($(call test_of,$(1))_DIR)$${PYTHONPATH:+:$$PYTHONPATH}

# A test compiles the bank's file list of its build and the bank's checkers, unless it names its
# own (_FILELIST, _SVA). The controller's tests name rtl/mfb_vrb_BUILD.f and dv/sva/vrb_sva.f, and
# the FDMT front end's name rtl/mfb_fdmt_BUILD.f and dv/sva/fdmt_sva.f.
# $(1) test name
test_list = $(or $($(1)_FILELIST),rtl/mfb_$($(1)_BUILD).f)
test_sva = $(or $($(1)_SVA),$(SVA_LIST))

# $(1) folder of the file list, $(2) test name
test_sources = -f $(1)/files.f $(addprefix -f ,$(call test_sva,$(2))) $($(2)_SRCS)

# Units land one at a time, so a test compiles the files of its build that
# exist and names the others. A unit that it needs and that is missing still
# fails to compile.
# $(1) folder, $(2) test name
define test_file_list
	@mkdir -p $(1)
	@awk '/^[+-]/ || /^\/\// || NF == 0 { print; next } \
	  { if (system("test -e " $$1) == 0) print; else print "  not yet present: " $$1 > "/dev/stderr" }' \
	  $(call test_list,$(2)) > $(1)/files.f
endef

# Start time of an entry, read when its outcome is recorded
entry_start = mkdir -p $(SUMMARY) && date +%s.%N > $(SUMMARY)/$@.start

.SECONDEXPANSION:

test-%: $$(addprefix sim-,$$(call sim_stems,$$*)) \
  $$(if $$(filter 1,$$(RUN_VERILATOR)),$$(addprefix verilator-,$$(call verilator_stems,$$*)))
	@:

sim-%:
	@$(if $(filter $(call test_of,$*),$(TESTS)),,echo "no test named $(call test_of,$*) is registered"; exit 1)
	@$(entry_start)
	@mkdir -p $(BUILD)/tests/$*/sim
	@rm -f $(BUILD)/tests/$*/sim/results.xml
	@echo "test $* (simulator)"
	$(call test_file_list,$(BUILD)/tests/$*,$(call test_of,$*))
	@$(call cocotb_env,$*,$(CURDIR)/$(BUILD)/tests/$*/sim/results.xml) \
	  timeout $(TEST_TIMEOUT) $(call sim_command,$($(call test_of,$*)_TOP),$(or \
	    $($(call test_of,$*)_DUT),$($(call test_of,$*)_TOP)),$(SEED),$(call \
	    test_sources,$(BUILD)/tests/$*,$(call test_of,$*))) \
	  > $(BUILD)/tests/$*/sim/sim.log 2>&1; result=$$?; \
	  $(call sim_errors,$(BUILD)/tests/$*/sim/sim.log); \
	  $(RESULTS) check --name $(call test_of,$*) --case "$(call case_of,$*)" \
	    --results $(BUILD)/tests/$*/sim/results.xml --exit $$result \
	    --log $(BUILD)/tests/$*/sim/sim.log --known $(KNOWN_FAILURES) --out $(SUMMARY)/$@.tsv

# Verilator starts every register from its own random value as well
VERILATOR_TEST_FLAGS := --assert --x-initial unique --x-assign unique -Wno-fatal -Wno-lint \
  -Wno-style --timescale 1ns/1ps --vpi --public-flat-rw --prefix Vtop -o Vtop
# The model of the whole block compiles in under a minute at -O1 and in about nine at the
# default -Os, and -O0 makes it run several times slower.
VERILATOR_OPT ?= -O1
# Verilator's slow files hold only what runs once, at the start (constructors, the symbol table
# that --vpi and --public-flat-rw make, the first settle, the set-up of the coverage points). In
# a model split over many files they are compiled at -O0, because the coverage set-up of the
# large build's top took 870 CPU seconds at -O1 and 14 at -O0, on one core. A small model is
# compiled as one file at VERILATOR_OPT.
VERILATOR_OPT_SLOW ?= -O0
VERILATOR_COVERAGE ?= 0
ifeq ($(VERILATOR_COVERAGE),1)
VERILATOR_TEST_FLAGS += --coverage-line --coverage-user $(COVERAGE_WAIVERS) -f dv/coverage/cover.f
endif

# Tests with one top and build share one Verilator model, built once as an entry of its own
# (verilate-TOP-BUILD), so a test waiting for it holds no job slot.
# $(1) test name, or model name
model_key = $($(1)_TOP)-$($(1)_BUILD)
model_dir = $(BUILD)/verilator/$(1)$(if $(filter 1,$(VERILATOR_COVERAGE)),-coverage)
VERILATOR_TESTS := $(foreach test,$(TESTS),$(if $(filter 1,$($(test)_VERILATOR)),$(test)))
$(foreach test,$(VERILATOR_TESTS),$(eval MODEL_TEST_$(call model_key,$(test)) ?= $(test)))
model_inputs = $(strip $($(1)_SRCS) $(call test_list,$(1)) $(call test_sva,$(1)))
model_owner = $(MODEL_TEST_$(call model_key,$(1)))
$(foreach test,$(VERILATOR_TESTS),$(if $(subst $(call model_inputs,$(test)),,$(call \
  model_inputs,$(call model_owner,$(test))))$(subst $(call model_inputs,$(call \
  model_owner,$(test))),,$(call model_inputs,$(test))),$(error $(test) shares a Verilator model \
  with $(call model_owner,$(test)) but names other sources)))

SIM_CHECKS := $(addprefix sim-,$(foreach test,$(TESTS),$(call sim_stems,$(test))))
VERILATOR_CHECKS := $(addprefix verilator-,$(foreach test,$(TESTS),$(call verilator_stems,$(test))))
MODEL_CHECKS := $(sort $(foreach test,$(VERILATOR_TESTS),verilate-$(call model_key,$(test))))

# A model compiles in the parallel make's own job slots, unless VERILATOR_BUILD_JOBS gives it a
# number of jobs of its own.
VERILATOR_BUILD_JOBS ?=

verilate-%:
	@$(entry_start)
	@echo "model $* (Verilator)"
	$(call test_file_list,$(call model_dir,$*),$(MODEL_TEST_$*))
	@$(VERILATOR) -cc --exe -Mdir $(call model_dir,$*) --top-module $($(MODEL_TEST_$*)_TOP) \
	    $(VERILATOR_TEST_FLAGS) -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	    $(call test_sources,$(call model_dir,$*),$(MODEL_TEST_$*)) $(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	    > $(call model_dir,$*)/build.log 2>&1 \
	  && $(MAKE) --no-print-directory $(addprefix -j,$(VERILATOR_BUILD_JOBS)) -C $(call model_dir,$*) -f Vtop.mk \
	    OPT_FAST=$(VERILATOR_OPT) OPT_SLOW=$(VERILATOR_OPT_SLOW) >> $(call model_dir,$*)/build.log 2>&1; \
	  if [ $$? -eq 0 ]; then status=pass; else status=fail; fi; \
	  $(RESULTS) record --name model.$* --status $$status --log $(call model_dir,$*)/build.log \
	    --out $(SUMMARY)/$@.tsv

# A model and then every Verilator entry on it, each recording its own outcome. The tests run
# even when the model fails, so that each of them fails too.
# $(1) model name
model_tests = $(foreach entry,$(VERILATOR_CHECKS),$(if $(filter $(1),$(call model_key,$(call \
  test_of,$(patsubst verilator-%,%,$(entry))))),$(entry)))

ci-model-%:
	-@$(MAKE) --no-print-directory verilate-$*
	-@$(MAKE) --no-print-directory -k $(call model_tests,$*) MODELS_BUILT=1

# MODELS_BUILT=1 leaves the model out of the prerequisites, for a run that built it already
verilator-%: $$(if $$(MODELS_BUILT),,$$(addprefix verilate-,$$(call model_key,$$(call test_of,$$*))))
	@$(entry_start)
	@mkdir -p $(BUILD)/tests/$*/verilator
	@rm -f $(addprefix $(BUILD)/tests/$*/verilator/,results.xml sim.log coverage.dat)
	@echo "test $* (Verilator)"
	@$(call cocotb_env,$*,$(CURDIR)/$(BUILD)/tests/$*/verilator/results.xml) \
	  timeout $(TEST_TIMEOUT) $(call model_dir,$(call model_key,$(call test_of,$*)))/Vtop \
	    +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+100 \
	    +verilator+coverage+file+$(BUILD)/tests/$*/verilator/coverage.dat \
	  > $(BUILD)/tests/$*/verilator/sim.log 2>&1; result=$$?; \
	  grep -E -A1 '%Error' $(BUILD)/tests/$*/verilator/sim.log 2> /dev/null | head -40; \
	  $(RESULTS) check --name $(call test_of,$*).verilator --case "$(call case_of,$*)" \
	    --results $(BUILD)/tests/$*/verilator/results.xml --exit $$result \
	    --log $(BUILD)/tests/$*/verilator/sim.log --known $(KNOWN_FAILURES) --out $(SUMMARY)/$@.tsv

# Coverage of the RTL and of the test plan's cover points, merged once every Verilator entry has
# written its data. In make ci those entries run inside the model entries. COVERAGE_RERUN=0 reads
# the data that the entries wrote before, without running them again.
COVERAGE_RERUN ?= 1
$(COVERAGE_CHECKS): | $(if $(filter 1,$(COVERAGE_RERUN)),$(if $(filter 1,$(CI_RUN)),$(CI_MODELS),$(VERILATOR_CHECKS)))

coverage:
	$(call run_checks,$(MODEL_CHECKS) $(VERILATOR_CHECKS) $(COVERAGE_CHECKS),VERILATOR_COVERAGE=1)

# Mutants, each applied to its own copy of the RTL
mutant-%:
	@$(entry_start)
	@mkdir -p $(SUMMARY)
	@$(PYTHON) dv/mutants/run.py --id $* --out $(SUMMARY)/$@.tsv

# Synthesis of the top or of one unit at the slow corner, outside CI
SYNTH_BUILD ?= small
SYNTH_TOP ?= $(TOP)
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# RAM macros behind the wrappers, whose simulation models in rtl/macros are not built
SYNTH_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
SYNTH_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))
# The units of the top stay whole, so that the reports count each one
SYNTH_UNITS := mfb_rst_sync mfb_ingest mfb_ctx mfb_dec mfb_norm mfb_fir mfb_sel mfb_peak mfb_time \
  mfb_clus mfb_topk mfb_coin mfb_out mfb_regs
VRB_SYNTH_UNITS := mfb_rst_sync mfb_vrb_in mfb_vrb_wr mfb_vrb_trig mfb_vrb_rd mfb_vrb_dump mfb_vrb_regs
FDMT_SYNTH_UNITS := mfb_rst_sync mfb_fdmt_in mfb_fdmt_tree mfb_fdmt_turn mfb_fdmt_sum mfb_fdmt_out \
  mfb_fdmt_regs
comma := ,
# $(1) top: its file list, the units it keeps whole and their instance=module pairs
synth_list = rtl/$(if $(filter $(VRB_TOP),$(1)),mfb_vrb,$(if $(filter mfb_fdmt%,$(1)),mfb_fdmt,mfb))_$(SYNTH_BUILD).f
synth_units = $(if $(filter $(TOP),$(1)),$(SYNTH_UNITS),$(if $(filter $(VRB_TOP),$(1)),$(VRB_SYNTH_UNITS),$(if \
  $(filter $(FDMT_TOP),$(1)),$(FDMT_SYNTH_UNITS))))
synth_instances = $(subst $(eval) ,$(comma),$(foreach unit,$(call synth_units,$(1)),$(patsubst \
  mfb_%,u_%,$(patsubst mfb_fdmt_%,mfb_%,$(patsubst mfb_vrb_%,mfb_%,$(unit))))=$(unit)))

# The summary's estimate can meet the clock while the timer misses it, so a run passes only when
# the whole block's worst slack at the timer is not negative as well
# $(1) tables of the run
timer_met = awk '$$1 == "whole" && $$2 == "block" { found = 1; ok = ($$7 !~ /^-/) } END { exit !(found && ok) }' $(1)

synth:
	$(call run_checks,synth-$(SYNTH_TOP))

synth-%:
	@$(entry_start)
	@mkdir -p $(BUILD)/synth/$(SYNTH_BUILD)/$* $(SUMMARY)
	@echo "synthesis $* ($(SYNTH_BUILD) build)"
	@$(call synth_command,$*,$(call synth_list,$*),syn/mfb.sdc,$(BUILD)/synth/$(SYNTH_BUILD)/$*,$(call \
	    synth_units,$*)) \
	    > $(BUILD)/synth/$(SYNTH_BUILD)/$*/synth.log 2>&1; result=$$?; \
	  if [ $$result -eq 0 ] && $(call synth_met,$(BUILD)/synth/$(SYNTH_BUILD)/$*/synth.log) \
	    $(if $(call synth_units,$*),&& $(call synth_tables,$(BUILD)/synth/$(SYNTH_BUILD)/$*,$(call \
	      synth_instances,$*)) \
	      >> $(BUILD)/synth/$(SYNTH_BUILD)/$*/synth.log 2>&1 \
	      && $(call timer_met,$(BUILD)/synth/$(SYNTH_BUILD)/$*/tables.rst)); \
	  then status=pass; else status=fail; fi; \
	  $(RESULTS) record --name synth.$(SYNTH_BUILD).$* --status $$status \
	    --log $(BUILD)/synth/$(SYNTH_BUILD)/$*/synth.log --out $(SUMMARY)/$@.tsv

# Layout of single units under OpenROAD-flow-scripts, outside CI. Each unit is synthesized
# alone with the block's constraints, laid out at both corners, checked from the flow's
# reports and proved equal to its RTL.
PNR_BUILD ?= small
PNR_UNITS ?= mfb_topk mfb_sel mfb_dec mfb_time mfb_ingest mfb_ctx mfb_coin mfb_out mfb_regs mfb_regs_ctrl \
  mfb_regs_count mfb_peak mfb_fir mfb_norm mfb_clus $(VRB_PNR_UNITS) $(FDMT_PNR_UNITS)
VRB_PNR_UNITS := mfb_vrb_in mfb_vrb_wr mfb_vrb_trig mfb_vrb_rd mfb_vrb_dump mfb_vrb_regs
FDMT_PNR_UNITS := mfb_fdmt_in mfb_fdmt_tree mfb_fdmt_turn mfb_fdmt_sum mfb_fdmt_out mfb_fdmt_regs
NUM_CORES ?= 4
# The flow's make always runs serially, even under make -j. Its rule for the floorplan's
# constraints names 2_1_floorplan.sdc, which only the floorplan step writes and no rule makes,
# so a parallel flow make can reach that rule early and stop. Units still lay out side by side,
# one flow make each, in the job slots of make pnr.
FLOW_MAKE = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile
# $(1) unit
pnr_dir = $(CURDIR)/$(BUILD)/pnr/$(PNR_BUILD)/$(1)
pnr_results = $(call pnr_dir,$(1))/results/asap7/mfb_$(PNR_BUILD)_$(1)/base
pnr_reports = $(call pnr_dir,$(1))/reports/asap7/mfb_$(PNR_BUILD)_$(1)/base
pnr_list = rtl/$(if $(filter mfb_vrb%,$(1)),mfb_vrb,$(if $(filter mfb_fdmt%,$(1)),mfb_fdmt,mfb))_$(PNR_BUILD).f
pnr_flow = $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/syn/layout/config.mk DESIGN_NAME=$(1) \
  MFB_LAYOUT_BUILD=$(PNR_BUILD) MFB_SYN_DIR=$(CURDIR)/syn MFB_LAYOUT_MACROS="$(SYNTH_MACROS)" \
  WORK_HOME=$(call pnr_dir,$(1)) FLOW_VARIANT=base NUM_CORES=$(NUM_CORES) OPENROAD_EXE=$(LAYOUT_EXE) \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc

pnr:
	$(call run_checks,$(addprefix pnr-,$(PNR_UNITS)))

pnr-%:
	@rm -rf $(call pnr_dir,$*)
	@mkdir -p $(call pnr_dir,$*)/synth $(call pnr_results,$*) $(SUMMARY)
	@echo "layout $* ($(PNR_BUILD) build)"
	@log=$(call pnr_dir,$*)/pnr.log; : > $$log; status=fail; \
	  if $(call synth_command,$*,$(call pnr_list,$*),syn/mfb.sdc,$(call pnr_dir,$*)/synth,) >> $$log 2>&1 \
	    && cp $(call pnr_dir,$*)/synth/netlist.v $(call pnr_results,$*)/1_2_yosys.v \
	    && cp syn/mfb.sdc $(call pnr_results,$*)/1_2_yosys.sdc \
	    && $(call pnr_flow,$*) finish >> $$log 2>&1 \
	    && $(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/layout/final_checks.tcl \
	      RUN_LOG_NAME_STEM=7_final_checks >> $$log 2>&1 \
	    && $(PYTHON) syn/layout/check_reports.py --reports $(call pnr_reports,$*) \
	      --logs $(call pnr_dir,$*)/logs/asap7/mfb_$(PNR_BUILD)_$*/base >> $$log 2>&1 \
	    && $(call equiv_command,$*,$(call pnr_list,$*),$(call pnr_results,$*)/6_final.v,$(call \
	      pnr_dir,$*)/synth/stages,$(call pnr_dir,$*)/equiv) >> $$log 2>&1; \
	  then status=pass; fi; \
	  $(RESULTS) record --name pnr.$(PNR_BUILD).$* --status $$status --log $$log --out $(SUMMARY)/$@.tsv

# Gate-level tests of the small build's synthesized netlist (from make synth), outside CI.
# Registers start unknown, and the cells' own models run without timing. A test with _COMPILED := 1
# runs on a compiled two-state model of the netlist instead, every register from a random value.
# GLS_NETLIST, when set, takes the place of the top's netlist from make synth.
GLS_NETLIST ?=
# The traffic test takes 30 to 45 minutes on the netlist, far past the timeout of a test on the RTL
GLS_TIMEOUT ?= 4800
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# $(1) top
gls_netlist = $(or $(GLS_NETLIST),$(BUILD)/synth/small/$(1)/netlist.v)
gls_sources = $(call gls_netlist,$(1)) $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v) $(GLS_CELL_DIR)/empty.v \
  $(addprefix rtl/macros/,$(addsuffix .v,$(SYNTH_MACROS)))
# $(1) test
gls_model_dir = $(BUILD)/gls/$(1)/model
GLS_HARNESS = $(COCOTB_SHARE)/lib/verilator/verilator.cpp
GLS_HARNESS_LINK = -Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator
GLS_TESTS := gls_reset gls_traffic gls_tau
VRB_GLS_TESTS := gls_vrb_reset gls_vrb_dump
gls_reset_TOP := $(TOP)
gls_reset_MODULE := test_gls_reset
gls_reset_DIR := dv/gls
gls_reset_FILTER := test_reset_from_unknown
gls_traffic_TOP := $(TOP)
gls_traffic_MODULE := test_top_traffic
gls_traffic_DIR := dv/tb
gls_traffic_FILTER := test_single_series
gls_tau_TOP := $(TOP)
gls_tau_MODULE := test_top_tau
gls_tau_DIR := dv/tb
gls_tau_FILTER := test_scattered_pulses_short
gls_tau_COMPILED := 1
gls_vrb_reset_TOP := $(VRB_TOP)
gls_vrb_reset_MODULE := test_gls_reset
gls_vrb_reset_DIR := dv/gls
gls_vrb_reset_FILTER := test_reset_from_unknown
gls_vrb_dump_TOP := $(VRB_TOP)
gls_vrb_dump_MODULE := test_vrb_dump
gls_vrb_dump_DIR := dv/vrb/tb
gls_vrb_dump_FILTER := test_single_dump
FDMT_GLS_TESTS := gls_fdmt_reset gls_fdmt_traffic
gls_fdmt_reset_TOP := $(FDMT_TOP)
gls_fdmt_reset_MODULE := test_gls_reset
gls_fdmt_reset_DIR := dv/gls
gls_fdmt_reset_FILTER := test_reset_from_unknown
gls_fdmt_traffic_TOP := $(FDMT_TOP)
gls_fdmt_traffic_MODULE := test_fdmt_traffic
gls_fdmt_traffic_DIR := dv/fdmt/tb
gls_fdmt_traffic_FILTER := test_single_pulse
gls_fdmt_traffic_COMPILED := 1

gls:
	$(call run_checks,$(GLS_TESTS))

# The controller's netlist comes from make synth SYNTH_TOP=mfb_vrb
gls-vrb:
	$(call run_checks,$(VRB_GLS_TESTS))

# The front end's netlist comes from make synth SYNTH_TOP=mfb_fdmt
gls-fdmt:
	$(call run_checks,$(FDMT_GLS_TESTS))

gls_%:
	@mkdir -p $(BUILD)/gls/$@ $(SUMMARY)
	@rm -f $(BUILD)/gls/$@/results.xml
	@echo "gate-level test $@"
	@test -s $(call gls_netlist,$($@_TOP)) || { echo "no netlist at $(call gls_netlist,$($@_TOP)):" \
	    "run make synth first"; exit 1; }; \
	  $(if $(filter 1,$($@_COMPILED)),rm -rf $(call gls_model_dir,$@) && ( $(call gls_model_command,$($@_TOP),$(call \
	    gls_model_dir,$@),$(call gls_sources,$($@_TOP)) $(GLS_HARNESS),$(GLS_HARNESS_LINK)) ) \
	    > $(BUILD)/gls/$@/build.log 2>&1 && ) \
	  $(call cocotb_env,$@,$(CURDIR)/$(BUILD)/gls/$@/results.xml) COCOTB_TEST_FILTER=$($@_FILTER) \
	  timeout $(GLS_TIMEOUT) $(if $(filter 1,$($@_COMPILED)),$(call gls_model_run,$(call gls_model_dir,$@)),$(call \
	    gls_command,$($@_TOP),$(call gls_sources,$($@_TOP)))) \
	  > $(BUILD)/gls/$@/sim.log 2>&1; result=$$?; \
	  $(RESULTS) check --name $@ --results $(BUILD)/gls/$@/results.xml --exit $$result \
	    --log $(BUILD)/gls/$@/sim.log --known $(KNOWN_FAILURES) --out $(SUMMARY)/$@.tsv

# Proofs and protocol models, outside CI
FORMAL_JOBS := $(wildcard dv/formal/*.sby)
MODELS := $(wildcard dv/murphi/*.m)

formal:
	$(call run_checks,$(patsubst dv/formal/%.sby,formal-%,$(FORMAL_JOBS)))

# A proof that has not finished in this many seconds fails. The bounded context proof takes
# from three to seven minutes when the machine is busy with the rest of CI.
FORMAL_TIMEOUT ?= 900

formal-%:
	@$(entry_start)
	@mkdir -p $(BUILD)/formal $(SUMMARY)
	@echo "formal $*"
	@if timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$* dv/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1; \
	  then status=pass; else status=fail; fi; \
	  $(RESULTS) record --name formal.$* --status $$status \
	    --log $(BUILD)/formal/$*.log --out $(SUMMARY)/$@.tsv

model:
	$(call run_checks,$(patsubst dv/murphi/%.m,model-%,$(MODELS)))

model-%:
	@$(entry_start)
	@mkdir -p $(BUILD)/model $(SUMMARY)
	@echo "model $*"
	@if rumur --output $(BUILD)/model/$*.c dv/murphi/$*.m > $(BUILD)/model/$*.log 2>&1 \
	  && cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread >> $(BUILD)/model/$*.log 2>&1 \
	  && timeout 300 $(BUILD)/model/$* >> $(BUILD)/model/$*.log 2>&1; \
	  then status=pass; else status=fail; fi; \
	  $(RESULTS) record --name model.$* --status $$status \
	    --log $(BUILD)/model/$*.log --out $(SUMMARY)/$@.tsv

clean:
	rm -rf $(addprefix $(BUILD)/,summary lint elab tests verilator mutants coverage synth pnr gls formal model)
