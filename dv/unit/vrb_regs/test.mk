TESTS += unit_vrb_regs unit_vrb_regs_large

unit_vrb_regs_TOP       := mfb_vrb_regs
unit_vrb_regs_MODULE    := test_vrb_regs
unit_vrb_regs_DIR       := dv/unit/vrb_regs
unit_vrb_regs_BUILD     := small
unit_vrb_regs_FILELIST  := rtl/mfb_vrb_small.f
unit_vrb_regs_SVA       := $(VRB_SVA_LIST)
unit_vrb_regs_SRCS      :=
unit_vrb_regs_VERILATOR := 1

unit_vrb_regs_large_TOP       := mfb_vrb_regs
unit_vrb_regs_large_MODULE    := test_vrb_regs
unit_vrb_regs_large_DIR       := dv/unit/vrb_regs
unit_vrb_regs_large_BUILD     := large
unit_vrb_regs_large_FILELIST  := rtl/mfb_vrb_large.f
unit_vrb_regs_large_SVA       := $(VRB_SVA_LIST)
unit_vrb_regs_large_SRCS      :=
unit_vrb_regs_large_VERILATOR := 0
