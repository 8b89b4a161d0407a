TESTS += unit_sel unit_sel_large

unit_sel_TOP       := mfb_sel
unit_sel_MODULE    := test_sel
unit_sel_DIR       := dv/unit/sel
unit_sel_BUILD     := small
unit_sel_SRCS      :=
unit_sel_VERILATOR := 1

unit_sel_large_TOP       := mfb_sel
unit_sel_large_MODULE    := test_sel
unit_sel_large_DIR       := dv/unit/sel
unit_sel_large_BUILD     := large
unit_sel_large_SRCS      :=
unit_sel_large_VERILATOR := 0
