# A cocotb test runs on Verilator only where it adds coverage (doc/verification.rst)
TESTS += top_regs
top_regs_TOP    := mfb_top
top_regs_MODULE := test_top_regs
top_regs_DIR    := dv/tb
top_regs_BUILD  := small
top_regs_SRCS   :=
top_regs_VERILATOR := 1
top_regs_VERILATOR_CASES := test_refused_writes test_reset_values test_strobes_interrupts_and_counter_clear
top_regs_SPLIT     := 1

TESTS += top_reset
top_reset_TOP    := mfb_top
top_reset_MODULE := test_top_reset
top_reset_DIR    := dv/tb
top_reset_BUILD  := small
top_reset_SRCS   :=
top_reset_VERILATOR := 1
top_reset_SPLIT     := 1

TESTS += top_coin_reset
top_coin_reset_TOP    := mfb_top
top_coin_reset_MODULE := test_top_coin_reset
top_coin_reset_DIR    := dv/tb
top_coin_reset_BUILD  := small
top_coin_reset_SRCS   :=
top_coin_reset_VERILATOR := 0
top_coin_reset_SPLIT     := 1

TESTS += top_traffic
top_traffic_TOP    := mfb_top
top_traffic_MODULE := test_top_traffic
top_traffic_DIR    := dv/tb
top_traffic_BUILD  := small
top_traffic_SRCS   :=
top_traffic_VERILATOR := 0
top_traffic_SPLIT     := 1

TESTS += top_random
top_random_TOP    := mfb_top
top_random_MODULE := test_top_random
top_random_DIR    := dv/tb
top_random_BUILD  := small
top_random_SRCS   :=
top_random_VERILATOR := 0
top_random_SPLIT     := 1

TESTS += top_coin_random
top_coin_random_TOP    := mfb_top
top_coin_random_MODULE := test_top_coin_random
top_coin_random_DIR    := dv/tb
top_coin_random_BUILD  := small
top_coin_random_SRCS   :=
top_coin_random_VERILATOR := 0
top_coin_random_SPLIT     := 1

TESTS += top_corner
top_corner_TOP    := mfb_top
top_corner_MODULE := test_top_corner
top_corner_DIR    := dv/tb
top_corner_BUILD  := small
top_corner_SRCS   :=
top_corner_VERILATOR := 1
top_corner_VERILATOR_CASES := test_constant_input test_full_ring_trigger_stall test_ring_write_errors
top_corner_SPLIT     := 1

TESTS += top_swap
top_swap_TOP    := mfb_top
top_swap_MODULE := test_top_swap
top_swap_DIR    := dv/tb
top_swap_BUILD  := small
top_swap_SRCS   :=
top_swap_VERILATOR := 1
top_swap_VERILATOR_CASES := \
  test_swap_settles_when_the_old_list_is_dropped test_swap_while_a_header_is_held_disabled
top_swap_SPLIT     := 1

TESTS += top_context
top_context_TOP    := mfb_top
top_context_MODULE := test_top_context
top_context_DIR    := dv/tb
top_context_BUILD  := small
top_context_SRCS   :=
top_context_VERILATOR := 1
top_context_VERILATOR_CASES := test_write_error_single_series
top_context_SPLIT     := 1

TESTS += top_framing
top_framing_TOP    := mfb_top
top_framing_MODULE := test_top_framing
top_framing_DIR    := dv/tb
top_framing_BUILD  := small
top_framing_SRCS   :=
top_framing_VERILATOR := 0
top_framing_SPLIT     := 1

TESTS += top_drain
top_drain_TOP    := mfb_top
top_drain_MODULE := test_top_drain
top_drain_DIR    := dv/tb
top_drain_BUILD  := small
top_drain_SRCS   :=
top_drain_VERILATOR := 1
top_drain_VERILATOR_CASES := test_disable_after_end_event_close test_disable_after_carried_close
top_drain_SPLIT     := 1

TESTS += top_reseed
top_reseed_TOP    := mfb_top
top_reseed_MODULE := test_top_reseed
top_reseed_DIR    := dv/tb
top_reseed_BUILD  := small
top_reseed_SRCS   :=
top_reseed_VERILATOR := 1
top_reseed_VERILATOR_CASES := test_seed_block_of_17_beats_by_header
top_reseed_SPLIT     := 1

TESTS += top_reseed_beams
top_reseed_beams_TOP    := mfb_top
top_reseed_beams_MODULE := test_top_reseed_beams
top_reseed_beams_DIR    := dv/tb
top_reseed_beams_BUILD  := small
top_reseed_beams_SRCS   :=
top_reseed_beams_VERILATOR := 0
top_reseed_beams_SPLIT     := 1

TESTS += top_reseed_large
top_reseed_large_TOP    := mfb_top
top_reseed_large_MODULE := test_top_reseed_large
top_reseed_large_DIR    := dv/tb
top_reseed_large_BUILD  := large
top_reseed_large_SRCS   :=
top_reseed_large_VERILATOR := 0

TESTS += top_order
top_order_TOP    := mfb_top
top_order_MODULE := test_top_order
top_order_DIR    := dv/tb
top_order_BUILD  := small
top_order_SRCS   :=
top_order_VERILATOR := 1
top_order_VERILATOR_CASES := test_order_break test_out_of_range_header
top_order_SPLIT     := 1

TESTS += top_measure
top_measure_TOP    := mfb_top
top_measure_MODULE := test_top_measure
top_measure_DIR    := dv/tb
top_measure_BUILD  := large
top_measure_SRCS   :=
top_measure_VERILATOR := 1
top_measure_VERILATOR_CASES := test_trigger_latency_worst
top_measure_SPLIT     := 1

TESTS += top_large
top_large_TOP    := mfb_top
top_large_MODULE := test_top_large
top_large_DIR    := dv/tb
top_large_BUILD  := large
top_large_SRCS   :=
top_large_VERILATOR := 0
top_large_SPLIT     := 1

TESTS += top_coin_large
top_coin_large_TOP    := mfb_top
top_coin_large_MODULE := test_top_coin_large
top_coin_large_DIR    := dv/tb
top_coin_large_BUILD  := large
top_coin_large_SRCS   :=
top_coin_large_VERILATOR := 0
top_coin_large_SPLIT     := 1

TESTS += top_storm
top_storm_TOP    := mfb_top
top_storm_MODULE := test_top_storm
top_storm_DIR    := dv/tb
top_storm_BUILD  := small
top_storm_SRCS   :=
top_storm_VERILATOR := 1
top_storm_VERILATOR_CASES := test_dense_storm_full_table
top_storm_SPLIT     := 1

TESTS += top_coin
top_coin_TOP    := mfb_top
top_coin_MODULE := test_top_coin
top_coin_DIR    := dv/tb
top_coin_BUILD  := small
top_coin_SRCS   :=
top_coin_VERILATOR := 1
top_coin_VERILATOR_CASES := test_coincidence_registers test_rule_edges test_key_older_than_window
top_coin_SPLIT     := 1

TESTS += top_tau
top_tau_TOP    := mfb_top
top_tau_MODULE := test_top_tau
top_tau_DIR    := dv/tb
top_tau_BUILD  := small
top_tau_SRCS   :=
top_tau_VERILATOR := 0
top_tau_SPLIT     := 1

TESTS += top_toa
top_toa_TOP    := mfb_top
top_toa_MODULE := test_top_toa
top_toa_DIR    := dv/tb
top_toa_BUILD  := small
top_toa_SRCS   :=
top_toa_VERILATOR := 0

TESTS += top_toa_large
top_toa_large_TOP    := mfb_top
top_toa_large_MODULE := test_top_toa
top_toa_large_DIR    := dv/tb
top_toa_large_BUILD  := large
top_toa_large_SRCS   :=
top_toa_large_VERILATOR := 0
