TESTS += unit_vrb_rd unit_vrb_rd_large

unit_vrb_rd_TOP       := mfb_vrb_rd
unit_vrb_rd_MODULE    := test_vrb_rd
unit_vrb_rd_DIR       := dv/unit/vrb_rd
unit_vrb_rd_BUILD     := small
unit_vrb_rd_FILELIST  := rtl/mfb_vrb_small.f
unit_vrb_rd_SVA       := $(VRB_SVA_LIST)
unit_vrb_rd_SRCS      :=
unit_vrb_rd_SPLIT     := 1
unit_vrb_rd_VERILATOR := 1

unit_vrb_rd_large_TOP       := mfb_vrb_rd
unit_vrb_rd_large_MODULE    := test_vrb_rd
unit_vrb_rd_large_DIR       := dv/unit/vrb_rd
unit_vrb_rd_large_BUILD     := large
unit_vrb_rd_large_FILELIST  := rtl/mfb_vrb_large.f
unit_vrb_rd_large_SVA       := $(VRB_SVA_LIST)
unit_vrb_rd_large_SRCS      :=
unit_vrb_rd_large_SPLIT     := 1
unit_vrb_rd_large_VERILATOR := 0
