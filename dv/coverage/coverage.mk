# Line and branch coverage of the RTL and the test plan's cover points, from the data that the
# Verilator runs write
COVERAGE_TARGET := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVER_POINTS := dv/coverage/cover_points.txt
COVERAGE_RTL := $(sort $(wildcard rtl/*.v))
COVERAGE_RUNS = $(patsubst verilator-%,%,$(VERILATOR_CHECKS))
COVERAGE_CHECKS := coverage-rtl coverage-covers

.PHONY: coverage-rtl coverage-covers

# Data older than any RTL file would measure another design, so it counts as missing
coverage-rtl:
	@$(entry_start)
	@mkdir -p $(BUILD)/coverage/rtl $(SUMMARY)
	@echo "coverage (Verilator, RTL lines and branches)"
	@log=$(BUILD)/coverage/rtl/coverage.log; : > $$log; rm -f $(BUILD)/coverage/rtl/report.txt; \
	  missing=0; data=; \
	  for test in $(COVERAGE_RUNS); do \
	    file=$(BUILD)/tests/$$test/verilator/coverage.dat; \
	    if [ ! -s $$file ]; then \
	      echo "no coverage data from $$test" | tee -a $$log; missing=1; \
	    elif [ -n "$$(find $(COVERAGE_RTL) -newer $$file)" ]; then \
	      echo "coverage data from $$test is older than the RTL" | tee -a $$log; missing=1; \
	    else \
	      data="$$data $$file"; \
	    fi; \
	  done; \
	  if [ -n "$$data" ] \
	    && verilator_coverage --write $(BUILD)/coverage/rtl/merged.dat $$data >> $$log 2>&1 \
	    && dv/coverage/rtl_coverage.sh $(BUILD)/coverage/rtl/merged.dat $(COVERAGE_EXCLUSIONS) \
	      $(BUILD)/coverage/rtl $(COVERAGE_TARGET) $(COVERAGE_RTL) 2>&1 | tee -a $$log \
	    && [ $$missing -eq 0 ]; then status=pass; else status=fail; fi; \
	  total=$$(awk '$$1 == "total" { print $$3 " of lines and " $$5 " of branches" }' \
	    $(BUILD)/coverage/rtl/report.txt 2> /dev/null); \
	  $(RESULTS) record --name coverage.rtl --status $$status \
	    --detail "$${total:-no figure}, $(COVERAGE_TARGET)% needed" --log $$log --out $(SUMMARY)/$@.tsv

# Every cover point of the test plan must be hit by at least one Verilator run
coverage-covers:
	@$(entry_start)
	@mkdir -p $(BUILD)/coverage
	@echo "coverage (Verilator, test plan cover points)"
	@$(RESULTS) covers --plan $(COVER_POINTS) --known $(KNOWN_FAILURES) --out $(SUMMARY)/$@.tsv \
	  $(wildcard $(patsubst %,$(BUILD)/tests/%/verilator/coverage.dat,$(COVERAGE_RUNS))) \
	  > $(BUILD)/coverage/covers.log 2>&1; status=$$?; cat $(BUILD)/coverage/covers.log; exit $$status

# Choice of the cases that run on Verilator. Every case of a test of the bank's or the controller's
# top runs on the coverage models, whatever its registration says, and the script then picks the
# fewest seconds of cases that hit every point the whole set hits, beside the kept runs. The unit
# tests stay as registered, and the reset tests stay whole, because reset in mid-traffic is where
# Verilator's start state and scheduling differ most from the simulator's. The system test is left
# out, because its wrapper holds a second instance of both blocks, whose points the checks count
# apart from those of the blocks' own tops.
CHOICE_TESTS = $(foreach test,$(TESTS),$(if $(filter $(TOP) $(VRB_TOP),$($(test)_TOP)),$(test)))
CHOICE_KEEP := unit_* top_reset.* vrb_reset.*
CHOICE_ALL = $(foreach test,$(CHOICE_TESTS),$(test)_VERILATOR=1 $(test)_VERILATOR_CASES=)
CHOICE_RUNS = $(filter-out $(foreach test,$(CHOICE_TESTS),$(test) $(test).%),$(COVERAGE_RUNS)) \
  $(foreach test,$(CHOICE_TESTS),$(call sim_stems,$(test)))

.PHONY: coverage-choice coverage-choose

coverage-choice:
	-@$(MAKE) --no-print-directory coverage $(CHOICE_ALL)
	@$(MAKE) --no-print-directory coverage-choose

# Reads the data and wall times that the last coverage-choice run left
coverage-choose:
	@mkdir -p $(BUILD)/coverage
	@$(PYTHON) dv/coverage/choose_cases.py --exclusions $(COVERAGE_EXCLUSIONS) --plan $(COVER_POINTS) \
	  --rtl $(COVERAGE_RTL) $(addprefix --keep ,$(CHOICE_KEEP)) \
	  $$(awk -F '\t' '$$1 == "TIME" { sub(/^verilator-/, "", $$2); print "--seconds", $$2 "=" $$3 }' \
	    $(wildcard $(patsubst %,$(SUMMARY)/verilator-%.tsv,$(CHOICE_RUNS))) /dev/null) \
	  $(patsubst %,$(BUILD)/tests/%/verilator/coverage.dat,$(CHOICE_RUNS)) | tee $(BUILD)/coverage/choice.txt
