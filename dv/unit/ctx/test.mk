TESTS += unit_ctx

unit_ctx_TOP       := mfb_ctx
unit_ctx_MODULE    := test_ctx
unit_ctx_DIR       := dv/unit/ctx
unit_ctx_BUILD     := small
unit_ctx_SRCS      :=
unit_ctx_VERILATOR := 1
