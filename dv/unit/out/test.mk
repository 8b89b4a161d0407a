TESTS += unit_out

unit_out_TOP       := mfb_out
unit_out_MODULE    := test_out
unit_out_DIR       := dv/unit/out
unit_out_BUILD     := small
# The checkers come in through the checker list once it names them
unit_out_SRCS      := $(filter-out $(shell cat dv/sva/sva.f 2>/dev/null),dv/sva/mfb_regs_checker.sv dv/sva/mfb_out_checker.sv dv/sva/mfb_bind_out.sv)
unit_out_VERILATOR := 0
