TESTS += unit_time
unit_time_TOP    := mfb_time
unit_time_MODULE := test_time
unit_time_DIR    := dv/unit/time
unit_time_BUILD  := small
unit_time_SRCS   :=
unit_time_VERILATOR := 1

TESTS += unit_time_large
unit_time_large_TOP    := mfb_time
unit_time_large_MODULE := test_time
unit_time_large_DIR    := dv/unit/time
unit_time_large_BUILD  := large
unit_time_large_SRCS   :=
unit_time_large_VERILATOR := 0
