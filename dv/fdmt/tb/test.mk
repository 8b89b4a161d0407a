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
fdmt_restart_VERILATOR_CASES := test_gap_leaves_partial_tile
fdmt_restart_SPLIT    := 1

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
fdmt_regs_VERILATOR_CASES := test_access_rules test_plan_window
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
fdmt_swap_VERILATOR_CASES := test_mask_write_while_pending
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
