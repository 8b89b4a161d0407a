TESTS += unit_ingest
unit_ingest_TOP    := mfb_ingest
unit_ingest_MODULE := test_ingest
unit_ingest_DIR    := dv/unit/ingest
unit_ingest_BUILD  := small
unit_ingest_SRCS   :=
unit_ingest_VERILATOR := 1

TESTS += unit_ingest_large
unit_ingest_large_TOP    := mfb_ingest
unit_ingest_large_MODULE := test_ingest
unit_ingest_large_DIR    := dv/unit/ingest
unit_ingest_large_BUILD  := large
unit_ingest_large_SRCS   :=
unit_ingest_large_VERILATOR := 0
