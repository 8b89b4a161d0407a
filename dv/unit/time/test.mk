TESTS += unit_time
unit_time_TOP    := mfb_time
unit_time_MODULE := test_time
unit_time_DIR    := dv/unit/time
unit_time_BUILD  := small
unit_time_SRCS   :=
unit_time_VERILATOR := 1
