TESTS += vrb_unit_regs vrb_unit_regs_large

vrb_unit_regs_TOP       := mfb_vrb_regs
vrb_unit_regs_MODULE    := test_vrb_regs
vrb_unit_regs_DIR       := dv/unit/vrb_regs
vrb_unit_regs_BUILD     := small
vrb_unit_regs_FILELIST  := rtl/mfb_vrb_small.f
vrb_unit_regs_SVA       := $(VRB_SVA_LIST)
vrb_unit_regs_SRCS      :=
vrb_unit_regs_VERILATOR := 1

vrb_unit_regs_large_TOP       := mfb_vrb_regs
vrb_unit_regs_large_MODULE    := test_vrb_regs
vrb_unit_regs_large_DIR       := dv/unit/vrb_regs
vrb_unit_regs_large_BUILD     := large
vrb_unit_regs_large_FILELIST  := rtl/mfb_vrb_large.f
vrb_unit_regs_large_SVA       := $(VRB_SVA_LIST)
vrb_unit_regs_large_SRCS      :=
vrb_unit_regs_large_VERILATOR := 0
