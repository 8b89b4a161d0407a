TESTS += unit_regs unit_regs_large

unit_regs_TOP       := mfb_regs_bench
unit_regs_MODULE    := test_regs
unit_regs_DIR       := dv/unit/regs
unit_regs_BUILD     := small
unit_regs_SRCS      := dv/unit/regs/mfb_regs_bench.v
unit_regs_VERILATOR := 0

unit_regs_large_TOP       := mfb_regs_bench
unit_regs_large_MODULE    := test_regs_large
unit_regs_large_DIR       := dv/unit/regs
unit_regs_large_BUILD     := large
unit_regs_large_SRCS      := dv/unit/regs/mfb_regs_bench.v
unit_regs_large_VERILATOR := 0
