TESTS += unit_regs

unit_regs_TOP       := mfb_regs
unit_regs_MODULE    := test_regs
unit_regs_DIR       := dv/unit/regs
unit_regs_BUILD     := small
# The checkers come in through the checker list once it names them
unit_regs_SRCS      := $(filter-out $(shell cat dv/sva/sva.f 2>/dev/null),dv/sva/mfb_regs_checker.sv dv/sva/mfb_out_checker.sv dv/sva/mfb_bind_out.sv)
unit_regs_VERILATOR := 0
