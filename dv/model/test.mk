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
