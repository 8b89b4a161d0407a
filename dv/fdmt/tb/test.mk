# Top-level tests of the FDMT front end on the small build, each compared sample for sample with the model

TESTS += fdmt_traffic
fdmt_traffic_TOP      := mfb_fdmt
fdmt_traffic_MODULE   := test_fdmt_traffic
fdmt_traffic_DIR      := dv/fdmt/tb
fdmt_traffic_BUILD    := small
fdmt_traffic_FILELIST := rtl/mfb_fdmt_small.f
fdmt_traffic_SVA      := dv/sva/fdmt_sva.f
fdmt_traffic_SRCS     :=
fdmt_traffic_VERILATOR := 1
fdmt_traffic_VERILATOR_CASES := test_pulses_widest_band
fdmt_traffic_SPLIT    := 1

TESTS += fdmt_restart
fdmt_restart_TOP      := mfb_fdmt
fdmt_restart_MODULE   := test_fdmt_restart
fdmt_restart_DIR      := dv/fdmt/tb
fdmt_restart_BUILD    := small
fdmt_restart_FILELIST := rtl/mfb_fdmt_small.f
fdmt_restart_SVA      := dv/sva/fdmt_sva.f
fdmt_restart_SRCS     :=
fdmt_restart_VERILATOR := 1
fdmt_restart_VERILATOR_CASES := test_gap_leaves_partial_tile test_restart_flag \
  test_kept_block_ends_in_a_shared_beat
fdmt_restart_SPLIT    := 1

TESTS += fdmt_input
fdmt_input_TOP      := mfb_fdmt
fdmt_input_MODULE   := test_fdmt_input
fdmt_input_DIR      := dv/fdmt/tb
fdmt_input_BUILD    := small
fdmt_input_FILELIST := rtl/mfb_fdmt_small.f
fdmt_input_SVA      := dv/sva/fdmt_sva.f
fdmt_input_SRCS     :=
fdmt_input_VERILATOR := 1
fdmt_input_VERILATOR_CASES := test_short_spectrum_before_the_shortest_interval
fdmt_input_SPLIT    := 1

TESTS += fdmt_memory
fdmt_memory_TOP      := mfb_fdmt
fdmt_memory_MODULE   := test_fdmt_memory
fdmt_memory_DIR      := dv/fdmt/tb
fdmt_memory_BUILD    := small
fdmt_memory_FILELIST := rtl/mfb_fdmt_small.f
fdmt_memory_SVA      := dv/sva/fdmt_sva.f
fdmt_memory_SRCS     :=
fdmt_memory_VERILATOR := 1
fdmt_memory_VERILATOR_CASES := test_ring_overtaken
fdmt_memory_SPLIT    := 1

TESTS += fdmt_large
fdmt_large_TOP      := mfb_fdmt
fdmt_large_MODULE   := test_fdmt_large
fdmt_large_DIR      := dv/fdmt/tb
fdmt_large_BUILD    := large
fdmt_large_FILELIST := rtl/mfb_fdmt_large.f
fdmt_large_SVA      := dv/sva/fdmt_sva.f
fdmt_large_SRCS     :=
fdmt_large_VERILATOR := 0
fdmt_large_SPLIT    := 1

# The small front end drives the small bank through a testbench wrapper
TESTS += fdmt_system
fdmt_system_TOP      := fdmt_system_tb
fdmt_system_MODULE   := test_fdmt_system
fdmt_system_DIR      := dv/fdmt/tb
fdmt_system_BUILD    := small
fdmt_system_FILELIST := $(BUILD)/fdmt_system/files.f
fdmt_system_SVA      := dv/sva/sva.f dv/sva/fdmt_sva.f
fdmt_system_SRCS     :=
fdmt_system_VERILATOR := 0
fdmt_system_SPLIT    := 1
# The random start goes to the bank, as in its own tests
fdmt_system_DUT      := mfb_top

# Both tops' file lists, each file once, and the wrapper
$(BUILD)/fdmt_system/files.f: rtl/mfb_fdmt_small.f rtl/mfb_small.f
	@mkdir -p $(@D)
	@awk '!seen[$$0]++' $^ > $@
	@echo dv/fdmt/tb/fdmt_system_tb.v >> $@

sim-fdmt_system.test_pulses_through_the_bank: $(BUILD)/fdmt_system/files.f

TESTS += fdmt_regs
fdmt_regs_TOP      := mfb_fdmt
fdmt_regs_MODULE   := test_fdmt_regs
fdmt_regs_DIR      := dv/fdmt/tb
fdmt_regs_BUILD    := small
fdmt_regs_FILELIST := rtl/mfb_fdmt_small.f
fdmt_regs_SVA      := dv/sva/fdmt_sva.f
fdmt_regs_SRCS     :=
fdmt_regs_VERILATOR := 1
fdmt_regs_VERILATOR_CASES := test_access_rules test_plan_window test_plan_does_not_fit
fdmt_regs_SPLIT    := 1

TESTS += fdmt_swap
fdmt_swap_TOP      := mfb_fdmt
fdmt_swap_MODULE   := test_fdmt_swap
fdmt_swap_DIR      := dv/fdmt/tb
fdmt_swap_BUILD    := small
fdmt_swap_FILELIST := rtl/mfb_fdmt_small.f
fdmt_swap_SVA      := dv/sva/fdmt_sva.f
fdmt_swap_SRCS     :=
fdmt_swap_VERILATOR := 1
fdmt_swap_VERILATOR_CASES := test_mask_write_while_pending test_mask_swap_under_traffic
fdmt_swap_SPLIT    := 1

TESTS += fdmt_disable
fdmt_disable_TOP      := mfb_fdmt
fdmt_disable_MODULE   := test_fdmt_disable
fdmt_disable_DIR      := dv/fdmt/tb
fdmt_disable_BUILD    := small
fdmt_disable_FILELIST := rtl/mfb_fdmt_small.f
fdmt_disable_SVA      := dv/sva/fdmt_sva.f
fdmt_disable_SRCS     :=
fdmt_disable_VERILATOR := 1
fdmt_disable_VERILATOR_CASES := test_disable_bank_stalled
fdmt_disable_SPLIT    := 1

TESTS += fdmt_errors
fdmt_errors_TOP      := mfb_fdmt
fdmt_errors_MODULE   := test_fdmt_errors
fdmt_errors_DIR      := dv/fdmt/tb
fdmt_errors_BUILD    := small
fdmt_errors_FILELIST := rtl/mfb_fdmt_small.f
fdmt_errors_SVA      := dv/sva/fdmt_sva.f
fdmt_errors_SRCS     :=
fdmt_errors_VERILATOR := 1
fdmt_errors_VERILATOR_CASES := test_write_error test_read_error
fdmt_errors_SPLIT    := 1

TESTS += fdmt_reset
fdmt_reset_TOP      := mfb_fdmt
fdmt_reset_MODULE   := test_fdmt_reset
fdmt_reset_DIR      := dv/fdmt/tb
fdmt_reset_BUILD    := small
fdmt_reset_FILELIST := rtl/mfb_fdmt_small.f
fdmt_reset_SVA      := dv/sva/fdmt_sva.f
fdmt_reset_SRCS     :=
fdmt_reset_VERILATOR := 1
fdmt_reset_VERILATOR_CASES := test_reset_under_traffic
fdmt_reset_SPLIT    := 1

# Kills mutants that stall the front end, within a short cycle limit
TESTS += fdmt_mutants
fdmt_mutants_TOP      := mfb_fdmt
fdmt_mutants_MODULE   := test_fdmt_mutants
fdmt_mutants_DIR      := dv/fdmt/tb
fdmt_mutants_BUILD    := small
fdmt_mutants_FILELIST := rtl/mfb_fdmt_small.f
fdmt_mutants_SVA      := dv/sva/fdmt_sva.f
fdmt_mutants_SRCS     :=
fdmt_mutants_VERILATOR := 0
fdmt_mutants_SPLIT    := 1

# Measured figures at full input rate on both builds. The large build's runs take hours on the simulator, so these
# are registered only for make measure-fdmt and stay out of CI.
FDMT_MEASURE_TIMEOUT ?= 21600
FDMT_MEASURE_DIR ?= $(BUILD)/measure-fdmt
FDMT_MEASURE_TESTS := fdmt_measure fdmt_measure_large

ifeq ($(FDMT_MEASURE),1)
TESTS += fdmt_measure
fdmt_measure_TOP      := mfb_fdmt
fdmt_measure_MODULE   := test_fdmt_measure
fdmt_measure_DIR      := dv/fdmt/tb
fdmt_measure_BUILD    := small
fdmt_measure_FILELIST := rtl/mfb_fdmt_small.f
fdmt_measure_SVA      := dv/sva/fdmt_sva.f
fdmt_measure_SRCS     :=
fdmt_measure_VERILATOR := 0
fdmt_measure_SPLIT    := 1

TESTS += fdmt_measure_large
fdmt_measure_large_TOP      := mfb_fdmt
fdmt_measure_large_MODULE   := test_fdmt_measure,test_fdmt_measure_large
fdmt_measure_large_DIR      := dv/fdmt/tb
fdmt_measure_large_BUILD    := large
fdmt_measure_large_FILELIST := rtl/mfb_fdmt_large.f
fdmt_measure_large_SVA      := dv/sva/fdmt_sva.f
fdmt_measure_large_SRCS     :=
fdmt_measure_large_VERILATOR := 0
fdmt_measure_large_SPLIT    := 1
endif

.PHONY: measure-fdmt

# Each case prints its figures on lines marked MEASURE, and the model's sensitivity checks print theirs too
measure-fdmt:
	-@$(MAKE) --no-print-directory -k $(addprefix test-,$(FDMT_MEASURE_TESTS)) FDMT_MEASURE=1 \
	  BUILD=$(FDMT_MEASURE_DIR) RUN_VERILATOR=0 TEST_TIMEOUT=$(FDMT_MEASURE_TIMEOUT)
	@mkdir -p $(FDMT_MEASURE_DIR)/model
	-@$(PYTHON) -m pytest -q -p no:cacheprovider -s dv/fdmt/model/tests/test_sensitivity.py \
	  > $(FDMT_MEASURE_DIR)/model/sensitivity.log 2>&1
	@status=0; for test in $(FDMT_MEASURE_TESTS); do \
	  logs="$$(ls $(FDMT_MEASURE_DIR)/tests/$$test.*/sim/sim.log 2> /dev/null)"; \
	  if [ -n "$$logs" ] && grep -q '^MEASURE ' $$logs; then \
	    sed -n 's/^.*\(MEASURE .*\)$$/\1/p' $$logs; \
	  else echo "no measured figures of $$test under $(FDMT_MEASURE_DIR)/tests"; status=1; fi; \
	done; \
	if grep -q ' build, model: ' $(FDMT_MEASURE_DIR)/model/sensitivity.log; then \
	  grep -E ' build, model: |  miss: ' $(FDMT_MEASURE_DIR)/model/sensitivity.log | sed 's/^/MEASURE fdmt model: /'; \
	else echo "no sensitivity figure of the model in $(FDMT_MEASURE_DIR)/model/sensitivity.log"; status=1; fi; \
	exit $$status
	@$(RESULTS) report $(foreach test,$(FDMT_MEASURE_TESTS),$(FDMT_MEASURE_DIR)/summary/sim-$(test).*.tsv)
