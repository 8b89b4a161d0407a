TESTS += unit_dec
unit_dec_TOP    := mfb_dec
unit_dec_MODULE := test_dec
unit_dec_DIR    := dv/unit/dec
unit_dec_BUILD  := small
unit_dec_SRCS   :=
unit_dec_VERILATOR := 1
