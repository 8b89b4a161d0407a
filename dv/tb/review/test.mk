# A cocotb test runs on Verilator only where it adds coverage (doc/verification.rst)
TESTS += review_datapath
review_datapath_TOP    := mfb_top
review_datapath_MODULE := test_review_gap,test_review_swap,test_review_step,test_review_short
review_datapath_DIR    := dv/tb/review
review_datapath_BUILD  := small
review_datapath_SRCS   :=
review_datapath_VERILATOR := 1
review_datapath_VERILATOR_CASES := \
  test_review_baseline_step test_review_gap_after_rising_pulse test_review_short_negative_baseline
review_datapath_SPLIT     := 1

TESTS += review_cluster
review_cluster_TOP    := mfb_top
review_cluster_MODULE := test_review_straddle,test_review_missing,test_review_repeat,test_review_box,test_review_flush
review_cluster_DIR    := dv/tb/review
review_cluster_BUILD  := small
review_cluster_SRCS   :=
review_cluster_VERILATOR := 1
review_cluster_VERILATOR_CASES := test_review_disable_with_carry test_review_missing_trial_with_carry
review_cluster_SPLIT     := 1
