TESTS += unit_fdmt_regs unit_fdmt_regs_large

unit_fdmt_regs_TOP       := mfb_fdmt_regs
unit_fdmt_regs_MODULE    := test_fdmt_regs
unit_fdmt_regs_DIR       := dv/unit/fdmt_regs
unit_fdmt_regs_BUILD     := small
unit_fdmt_regs_FILELIST  := rtl/mfb_fdmt_small.f
unit_fdmt_regs_SVA       := $(FDMT_SVA_LIST)
unit_fdmt_regs_SRCS      :=
unit_fdmt_regs_VERILATOR := 1

unit_fdmt_regs_large_TOP       := mfb_fdmt_regs
unit_fdmt_regs_large_MODULE    := test_fdmt_regs
unit_fdmt_regs_large_DIR       := dv/unit/fdmt_regs
unit_fdmt_regs_large_BUILD     := large
unit_fdmt_regs_large_FILELIST  := rtl/mfb_fdmt_large.f
unit_fdmt_regs_large_SVA       := $(FDMT_SVA_LIST)
unit_fdmt_regs_large_SRCS      :=
unit_fdmt_regs_large_VERILATOR := 0
