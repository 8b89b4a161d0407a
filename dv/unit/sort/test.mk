TESTS += unit_sort

unit_sort_TOP       := mfb_sort_bench
unit_sort_MODULE    := test_sort
unit_sort_DIR       := dv/unit/sort
unit_sort_BUILD     := small
unit_sort_SRCS      := dv/unit/sort/mfb_sort_bench.v
unit_sort_VERILATOR := 1
