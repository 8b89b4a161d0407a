TESTS += unit_peak unit_peak_large

unit_peak_TOP       := mfb_peak
unit_peak_MODULE    := test_peak
unit_peak_DIR       := dv/unit/peak
unit_peak_BUILD     := small
unit_peak_SRCS      :=
unit_peak_VERILATOR := 1

unit_peak_large_TOP       := mfb_peak
unit_peak_large_MODULE    := test_peak
unit_peak_large_DIR       := dv/unit/peak
unit_peak_large_BUILD     := large
unit_peak_large_SRCS      :=
unit_peak_large_VERILATOR := 1
