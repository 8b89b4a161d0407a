TESTS += unit_dec
unit_dec_TOP    := mfb_dec
unit_dec_MODULE := test_dec
unit_dec_DIR    := dv/unit/dec
unit_dec_BUILD  := small
unit_dec_SRCS   :=
unit_dec_VERILATOR := 1

TESTS += unit_dec_large
unit_dec_large_TOP    := mfb_dec
unit_dec_large_MODULE := test_dec
unit_dec_large_DIR    := dv/unit/dec
unit_dec_large_BUILD  := large
unit_dec_large_SRCS   :=
unit_dec_large_VERILATOR := 0
