TESTS += unit_ingest
unit_ingest_TOP    := mfb_ingest
unit_ingest_MODULE := test_ingest
unit_ingest_DIR    := dv/unit/ingest
unit_ingest_BUILD  := small
unit_ingest_SRCS   :=
unit_ingest_VERILATOR := 1
