# Long measurement run of the requirements' targets, outside CI: every target on the large build, and the tau
# choice and saturation flag on the small build as well

MEASURE_PULSES ?= 240
MEASURE_PERIODS ?= 8
MEASURE_TIMEOUT ?= 21600
MEASURE_DIR ?= $(BUILD)/measure
MEASURE_TESTS := top_measure top_tau

.PHONY: measure

# The tests read the pulse and period counts from their environment and mark their table lines with MEASURE
measure:
	-@MFB_MEASURE_PULSES=$(MEASURE_PULSES) MFB_MEASURE_PERIODS=$(MEASURE_PERIODS) \
	  $(MAKE) --no-print-directory -k $(addprefix test-,$(MEASURE_TESTS)) BUILD=$(MEASURE_DIR) RUN_VERILATOR=0 \
	  TEST_TIMEOUT=$(MEASURE_TIMEOUT)
	@status=0; for test in $(MEASURE_TESTS); do \
	  logs="$$(ls $(MEASURE_DIR)/tests/$$test.*/sim/sim.log 2> /dev/null)"; \
	  if [ -n "$$logs" ] && grep -q 'MEASURE ' $$logs; then \
	    sed -n 's/^.*MEASURE \(.*\)$$/\1/p' $$logs; \
	  else echo "no measurement table of $$test under $(MEASURE_DIR)/tests"; status=1; fi; \
	done; exit $$status
	@$(RESULTS) report $(foreach test,$(MEASURE_TESTS),$(MEASURE_DIR)/summary/sim-$(test).*.tsv)
