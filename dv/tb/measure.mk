# Long measurement run of the requirements' targets on the large build, outside CI

MEASURE_PULSES ?= 240
MEASURE_PERIODS ?= 8
MEASURE_TIMEOUT ?= 21600
MEASURE_DIR ?= $(BUILD)/measure

.PHONY: measure

# The test reads the pulse and period counts from its environment and marks its table lines with MEASURE
measure:
	-@MFB_MEASURE_PULSES=$(MEASURE_PULSES) MFB_MEASURE_PERIODS=$(MEASURE_PERIODS) \
	  $(MAKE) --no-print-directory test-top_measure BUILD=$(MEASURE_DIR) RUN_VERILATOR=0 \
	  TEST_TIMEOUT=$(MEASURE_TIMEOUT)
	@logs="$$(ls $(MEASURE_DIR)/tests/top_measure*/sim/sim.log 2> /dev/null)"; \
	if [ -n "$$logs" ] && grep -q 'MEASURE ' $$logs; then \
	  sed -n 's/^.*MEASURE \(.*\)$$/\1/p' $$logs; \
	else echo "no measurement table under $(MEASURE_DIR)/tests"; exit 1; fi
	@$(RESULTS) report $(MEASURE_DIR)/summary/sim-top_measure*.tsv
