# The checkers come in through the controller's checker list once the test flow reads it
VRB_TRIG_SVA := dv/sva/mfb_vrb_trig_checker.sv dv/sva/mfb_vrb_trig_sweep_checker.sv \
  dv/sva/mfb_vrb_dump_checker.sv dv/sva/mfb_vrb_bind_trig.sv
VRB_TRIG_SRCS := $(if $(filter dv/sva/vrb_sva.f,$(SVA_LIST)),,+incdir+dv/sva $(VRB_TRIG_SVA))

TESTS += unit_vrb_trig
unit_vrb_trig_TOP       := mfb_vrb_trig
unit_vrb_trig_MODULE    := test_vrb_trig
unit_vrb_trig_DIR       := dv/unit/vrb_trig
unit_vrb_trig_BUILD     := vrb_small
unit_vrb_trig_SRCS      := $(VRB_TRIG_SRCS)
unit_vrb_trig_VERILATOR := 1

TESTS += unit_vrb_trig_large
unit_vrb_trig_large_TOP       := mfb_vrb_trig
unit_vrb_trig_large_MODULE    := test_vrb_trig
unit_vrb_trig_large_DIR       := dv/unit/vrb_trig
unit_vrb_trig_large_BUILD     := vrb_large
unit_vrb_trig_large_SRCS      := $(VRB_TRIG_SRCS)
unit_vrb_trig_large_VERILATOR := 0

TESTS += unit_vrb_dump
unit_vrb_dump_TOP       := mfb_vrb_dump
unit_vrb_dump_MODULE    := test_vrb_dump
unit_vrb_dump_DIR       := dv/unit/vrb_trig
unit_vrb_dump_BUILD     := vrb_small
unit_vrb_dump_SRCS      := $(VRB_TRIG_SRCS)
unit_vrb_dump_VERILATOR := 1

TESTS += unit_vrb_dump_large
unit_vrb_dump_large_TOP       := mfb_vrb_dump
unit_vrb_dump_large_MODULE    := test_vrb_dump
unit_vrb_dump_large_DIR       := dv/unit/vrb_trig
unit_vrb_dump_large_BUILD     := vrb_large
unit_vrb_dump_large_SRCS      := $(VRB_TRIG_SRCS)
unit_vrb_dump_large_VERILATOR := 0
