# Self-checks of the front end's reference model, run with pytest rather than the simulator
TESTS += fdmt_model
fdmt_model_DIR := dv/fdmt/model
fdmt_model_VERILATOR := 0

sim-fdmt_model:
	@$(entry_start)
	@mkdir -p $(BUILD)/tests/fdmt_model $(SUMMARY)
	@rm -f $(BUILD)/tests/fdmt_model/results.xml
	@echo "test fdmt_model (pytest)"
	@$(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=$(BUILD)/tests/fdmt_model/results.xml dv/fdmt/model/tests \
	  > $(BUILD)/tests/fdmt_model/pytest.log 2>&1; result=$$?; \
	  $(RESULTS) check --name fdmt_model --results $(BUILD)/tests/fdmt_model/results.xml --exit $$result \
	    --log $(BUILD)/tests/fdmt_model/pytest.log --known $(KNOWN_FAILURES) --out $(SUMMARY)/$@.tsv
