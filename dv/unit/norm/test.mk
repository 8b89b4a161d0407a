TESTS += unit_norm unit_norm_large

unit_norm_TOP       := mfb_norm
unit_norm_MODULE    := test_norm
unit_norm_DIR       := dv/unit/norm
unit_norm_BUILD     := small
unit_norm_SRCS      :=
unit_norm_VERILATOR := 1

unit_norm_large_TOP       := mfb_norm
unit_norm_large_MODULE    := test_norm
unit_norm_large_DIR       := dv/unit/norm
unit_norm_large_BUILD     := large
unit_norm_large_SRCS      :=
unit_norm_large_VERILATOR := 0
