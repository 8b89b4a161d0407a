TESTS += unit_clus
unit_clus_TOP := mfb_clus
unit_clus_MODULE := test_clus
unit_clus_DIR := dv/unit/clus
unit_clus_BUILD := small
unit_clus_SRCS :=
unit_clus_VERILATOR := 1
