TESTS += unit_clus
unit_clus_TOP := mfb_clus
unit_clus_MODULE := test_clus
unit_clus_DIR := dv/unit/clus
unit_clus_BUILD := small
unit_clus_SRCS :=
unit_clus_VERILATOR := 1

TESTS += unit_clus_large
unit_clus_large_TOP := mfb_clus
unit_clus_large_MODULE := test_clus
unit_clus_large_DIR := dv/unit/clus
unit_clus_large_BUILD := large
unit_clus_large_SRCS :=
unit_clus_large_VERILATOR := 0
