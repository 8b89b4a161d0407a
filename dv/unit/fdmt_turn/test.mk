TESTS += unit_fdmt_turn unit_fdmt_turn_large

unit_fdmt_turn_TOP       := mfb_fdmt_turn
unit_fdmt_turn_MODULE    := test_fdmt_turn
unit_fdmt_turn_DIR       := dv/unit/fdmt_turn
unit_fdmt_turn_BUILD     := small
unit_fdmt_turn_FILELIST  := dv/unit/fdmt_turn/turn_small.f
unit_fdmt_turn_SVA       := dv/unit/fdmt_turn/sva.f
unit_fdmt_turn_SRCS      :=
unit_fdmt_turn_SPLIT     := 1
unit_fdmt_turn_VERILATOR := 1

unit_fdmt_turn_large_TOP       := mfb_fdmt_turn
unit_fdmt_turn_large_MODULE    := test_fdmt_turn
unit_fdmt_turn_large_DIR       := dv/unit/fdmt_turn
unit_fdmt_turn_large_BUILD     := large
unit_fdmt_turn_large_FILELIST  := dv/unit/fdmt_turn/turn_large.f
unit_fdmt_turn_large_SVA       := dv/unit/fdmt_turn/sva.f
unit_fdmt_turn_large_SRCS      :=
unit_fdmt_turn_large_SPLIT     := 1
unit_fdmt_turn_large_VERILATOR := 0
