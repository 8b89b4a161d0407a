TESTS += unit_topk unit_topk_large

unit_topk_TOP       := mfb_topk
unit_topk_MODULE    := test_topk
unit_topk_DIR       := dv/unit/topk
unit_topk_BUILD     := small
unit_topk_SRCS      :=
unit_topk_VERILATOR := 1

unit_topk_large_TOP       := mfb_topk
unit_topk_large_MODULE    := test_topk
unit_topk_large_DIR       := dv/unit/topk
unit_topk_large_BUILD     := large
unit_topk_large_SRCS      :=
unit_topk_large_VERILATOR := 0
