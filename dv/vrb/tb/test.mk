# Tests of the ring-buffer controller, most on the small build. The small build's tests also run on
# Verilator for coverage, which takes a few seconds a case once the model is built.

TESTS += vrb_dump
vrb_dump_TOP      := mfb_vrb
vrb_dump_MODULE   := test_vrb_dump
vrb_dump_DIR      := dv/vrb/tb
vrb_dump_BUILD    := small
vrb_dump_FILELIST := rtl/mfb_vrb_small.f
vrb_dump_SVA      := dv/sva/vrb_sva.f
vrb_dump_SRCS     :=
vrb_dump_VERILATOR := 1
vrb_dump_SPLIT    := 1

TESTS += vrb_states
vrb_states_TOP      := mfb_vrb
vrb_states_MODULE   := test_vrb_states
vrb_states_DIR      := dv/vrb/tb
vrb_states_BUILD    := small
vrb_states_FILELIST := rtl/mfb_vrb_small.f
vrb_states_SVA      := dv/sva/vrb_sva.f
vrb_states_SRCS     :=
vrb_states_VERILATOR := 1
vrb_states_SPLIT    := 1

TESTS += vrb_restart
vrb_restart_TOP      := mfb_vrb
vrb_restart_MODULE   := test_vrb_restart
vrb_restart_DIR      := dv/vrb/tb
vrb_restart_BUILD    := small
vrb_restart_FILELIST := rtl/mfb_vrb_small.f
vrb_restart_SVA      := dv/sva/vrb_sva.f
vrb_restart_SRCS     :=
vrb_restart_VERILATOR := 1
vrb_restart_SPLIT    := 1

TESTS += vrb_regs
vrb_regs_TOP      := mfb_vrb
vrb_regs_MODULE   := test_vrb_regs
vrb_regs_DIR      := dv/vrb/tb
vrb_regs_BUILD    := small
vrb_regs_FILELIST := rtl/mfb_vrb_small.f
vrb_regs_SVA      := dv/sva/vrb_sva.f
vrb_regs_SRCS     :=
vrb_regs_VERILATOR := 1
vrb_regs_SPLIT    := 1

TESTS += vrb_input
vrb_input_TOP      := mfb_vrb
vrb_input_MODULE   := test_vrb_input
vrb_input_DIR      := dv/vrb/tb
vrb_input_BUILD    := small
vrb_input_FILELIST := rtl/mfb_vrb_small.f
vrb_input_SVA      := dv/sva/vrb_sva.f
vrb_input_SRCS     :=
vrb_input_VERILATOR := 1
vrb_input_SPLIT    := 1

TESTS += vrb_reset
vrb_reset_TOP      := mfb_vrb
vrb_reset_MODULE   := test_vrb_reset
vrb_reset_DIR      := dv/vrb/tb
vrb_reset_BUILD    := small
vrb_reset_FILELIST := rtl/mfb_vrb_small.f
vrb_reset_SVA      := dv/sva/vrb_sva.f
vrb_reset_SRCS     :=
vrb_reset_VERILATOR := 1
vrb_reset_SPLIT    := 1

TESTS += vrb_rate
vrb_rate_TOP      := mfb_vrb
vrb_rate_MODULE   := test_vrb_rate
vrb_rate_DIR      := dv/vrb/tb
vrb_rate_BUILD    := small
vrb_rate_FILELIST := rtl/mfb_vrb_small.f
vrb_rate_SVA      := dv/sva/vrb_sva.f
vrb_rate_SRCS     :=
vrb_rate_VERILATOR := 1
vrb_rate_SPLIT    := 1

TESTS += vrb_large
vrb_large_TOP      := mfb_vrb
vrb_large_MODULE   := test_vrb_large
vrb_large_DIR      := dv/vrb/tb
vrb_large_BUILD    := large
vrb_large_FILELIST := rtl/mfb_vrb_large.f
vrb_large_SVA      := dv/sva/vrb_sva.f
vrb_large_SRCS     :=
vrb_large_VERILATOR := 0
vrb_large_SPLIT    := 1

TESTS += vrb_random
vrb_random_TOP      := mfb_vrb
vrb_random_MODULE   := test_vrb_random
vrb_random_DIR      := dv/vrb/tb
vrb_random_BUILD    := small
vrb_random_FILELIST := rtl/mfb_vrb_small.f
vrb_random_SVA      := dv/sva/vrb_sva.f
vrb_random_SRCS     :=
vrb_random_VERILATOR := 1
vrb_random_SPLIT    := 1

# The small bank drives the small controller through a testbench wrapper
TESTS += vrb_system
vrb_system_TOP      := vrb_system_tb
vrb_system_MODULE   := test_vrb_system
vrb_system_DIR      := dv/vrb/tb
vrb_system_BUILD    := small
vrb_system_FILELIST := $(BUILD)/vrb_system/files.f
vrb_system_SVA      := dv/sva/sva.f dv/sva/vrb_sva.f
vrb_system_SRCS     :=
vrb_system_VERILATOR := 0
vrb_system_SPLIT    := 1
# The random start goes to the bank, as in its own tests, and the controller starts unknown until its
# reset. Drawn over the whole wrapper, the bank's list checkers saw unknown data throughout.
vrb_system_DUT      := mfb_top

# Both tops' file lists, each file once, and the wrapper
$(BUILD)/vrb_system/files.f: rtl/mfb_vrb_small.f rtl/mfb_small.f
	@mkdir -p $(@D)
	@awk '!seen[$$0]++' $^ > $@
	@echo dv/vrb/tb/vrb_system_tb.v >> $@

# The system test's case needs the list
sim-vrb_system.test_bank_triggers_give_dumps: $(BUILD)/vrb_system/files.f

# Decisions at their exact clock
TESTS += vrb_corner
vrb_corner_TOP      := mfb_vrb
vrb_corner_MODULE   := test_vrb_corner
vrb_corner_DIR      := dv/vrb/tb
vrb_corner_BUILD    := small
vrb_corner_FILELIST := rtl/mfb_vrb_small.f
vrb_corner_SVA      := dv/sva/vrb_sva.f
vrb_corner_SRCS     :=
vrb_corner_VERILATOR := 1
vrb_corner_SPLIT    := 1
