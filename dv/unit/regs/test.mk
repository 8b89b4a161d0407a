TESTS += unit_regs

unit_regs_TOP       := mfb_regs_bench
unit_regs_MODULE    := test_regs
unit_regs_DIR       := dv/unit/regs
unit_regs_BUILD     := small
unit_regs_SRCS      := dv/unit/regs/mfb_regs_bench.v
unit_regs_VERILATOR := 0
