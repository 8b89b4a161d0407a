TESTS += unit_ctx

unit_ctx_TOP       := mfb_ctx
unit_ctx_MODULE    := test_ctx
unit_ctx_DIR       := dv/unit/ctx
unit_ctx_BUILD     := small
unit_ctx_SRCS      := dv/sva/mfb_ctx_checker.sv dv/sva/mfb_bind_ctx.sv
unit_ctx_VERILATOR := 0
