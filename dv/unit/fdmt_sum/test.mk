TESTS += unit_fdmt_sum unit_fdmt_sum_large

unit_fdmt_sum_TOP       := mfb_fdmt_sum
unit_fdmt_sum_MODULE    := test_fdmt_sum
unit_fdmt_sum_DIR       := dv/unit/fdmt_sum
unit_fdmt_sum_BUILD     := small
unit_fdmt_sum_FILELIST  := dv/unit/fdmt_sum/sum_small.f
unit_fdmt_sum_SVA       := dv/unit/fdmt_sum/sva.f
unit_fdmt_sum_SRCS      :=
unit_fdmt_sum_SPLIT     := 1
unit_fdmt_sum_VERILATOR := 1

unit_fdmt_sum_large_TOP       := mfb_fdmt_sum
unit_fdmt_sum_large_MODULE    := test_fdmt_sum_large
unit_fdmt_sum_large_DIR       := dv/unit/fdmt_sum
unit_fdmt_sum_large_BUILD     := large
unit_fdmt_sum_large_FILELIST  := dv/unit/fdmt_sum/sum_large.f
unit_fdmt_sum_large_SVA       := dv/unit/fdmt_sum/sva.f
unit_fdmt_sum_large_SRCS      :=
unit_fdmt_sum_large_SPLIT     := 1
unit_fdmt_sum_large_VERILATOR := 0
