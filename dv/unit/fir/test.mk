TESTS += unit_fir unit_fir_large

unit_fir_TOP       := mfb_fir
unit_fir_MODULE    := test_fir
unit_fir_DIR       := dv/unit/fir
unit_fir_BUILD     := small
unit_fir_SRCS      :=
unit_fir_VERILATOR := 1

unit_fir_large_TOP       := mfb_fir
unit_fir_large_MODULE    := test_fir
unit_fir_large_DIR       := dv/unit/fir
unit_fir_large_BUILD     := large
unit_fir_large_SRCS      :=
unit_fir_large_VERILATOR := 0
