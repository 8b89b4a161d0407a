TESTS += vrb_top_smoke vrb_top_smoke_large

vrb_top_smoke_TOP       := mfb_vrb
vrb_top_smoke_MODULE    := test_vrb_smoke
vrb_top_smoke_DIR       := dv/vrb_top
vrb_top_smoke_BUILD     := small
vrb_top_smoke_FILELIST  := rtl/mfb_vrb_small.f
vrb_top_smoke_SVA       := $(VRB_SVA_LIST)
vrb_top_smoke_SRCS      :=
vrb_top_smoke_VERILATOR := 0

vrb_top_smoke_large_TOP       := mfb_vrb
vrb_top_smoke_large_MODULE    := test_vrb_smoke
vrb_top_smoke_large_DIR       := dv/vrb_top
vrb_top_smoke_large_BUILD     := large
vrb_top_smoke_large_FILELIST  := rtl/mfb_vrb_large.f
vrb_top_smoke_large_SVA       := $(VRB_SVA_LIST)
vrb_top_smoke_large_SRCS      :=
vrb_top_smoke_large_VERILATOR := 1
