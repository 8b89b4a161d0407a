# Self-checks of the reference model, run with pytest rather than the simulator
TESTS += model
model_DIR := dv/model
model_VERILATOR := 0

sim-model:
	@$(entry_start)
	@mkdir -p $(BUILD)/tests/model $(SUMMARY)
	@rm -f $(BUILD)/tests/model/results.xml
	@echo "test model (pytest)"
	@$(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=$(BUILD)/tests/model/results.xml dv/model/tests \
	  > $(BUILD)/tests/model/pytest.log 2>&1; result=$$?; \
	  $(RESULTS) check --name model --results $(BUILD)/tests/model/results.xml --exit $$result \
	    --log $(BUILD)/tests/model/pytest.log --known $(KNOWN_FAILURES) --out $(SUMMARY)/$@.tsv

# The tau estimators on the pulses of the tau study, and the bank fit at S/N 15 to 20 on many rounds, outside CI
TAU_STUDY_DIR ?= $(BUILD)/tau-study

.PHONY: tau-study

tau-study:
	@mkdir -p $(TAU_STUDY_DIR)
	@echo "tau study (pytest, about 9 minutes)"
	@MFB_TAU_STUDY=full $(PYTHON) -m pytest -q -s -p no:cacheprovider --junitxml=$(TAU_STUDY_DIR)/results.xml \
	  dv/model/tests/test_tau_estimators.py dv/model/tests/test_tau_bounds.py::test_fit_bound \
	  > $(TAU_STUDY_DIR)/pytest.log 2>&1; result=$$?; cat $(TAU_STUDY_DIR)/pytest.log; exit $$result

# Best-member rules of the clustering against the time-of-arrival target, outside CI
ARRIVAL_STUDY_DIR ?= $(BUILD)/arrival-study

.PHONY: arrival-study

arrival-study:
	@mkdir -p $(ARRIVAL_STUDY_DIR)
	@echo "arrival study (two processes, about 20 minutes)"
	@$(PYTHON) dv/model/arrival_study.py 2>&1 | tee $(ARRIVAL_STUDY_DIR)/study.log
