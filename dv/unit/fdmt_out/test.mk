TESTS += unit_fdmt_out unit_fdmt_out_large

unit_fdmt_out_TOP       := mfb_fdmt_out
unit_fdmt_out_MODULE    := test_fdmt_out
unit_fdmt_out_DIR       := dv/unit/fdmt_out
unit_fdmt_out_BUILD     := small
unit_fdmt_out_FILELIST  := rtl/mfb_fdmt_small.f
unit_fdmt_out_SVA       := $(FDMT_SVA_LIST)
unit_fdmt_out_SRCS      :=
unit_fdmt_out_VERILATOR := 1

unit_fdmt_out_large_TOP       := mfb_fdmt_out
unit_fdmt_out_large_MODULE    := test_fdmt_out
unit_fdmt_out_large_DIR       := dv/unit/fdmt_out
unit_fdmt_out_large_BUILD     := large
unit_fdmt_out_large_FILELIST  := rtl/mfb_fdmt_large.f
unit_fdmt_out_large_SVA       := $(FDMT_SVA_LIST)
unit_fdmt_out_large_SRCS      :=
unit_fdmt_out_large_VERILATOR := 0
