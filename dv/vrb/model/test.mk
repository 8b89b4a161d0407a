# Self-checks of the controller's reference model, run with pytest rather than the simulator
TESTS += vrb_model
vrb_model_DIR := dv/vrb/model
vrb_model_VERILATOR := 0

sim-vrb_model:
	@$(entry_start)
	@mkdir -p $(BUILD)/tests/vrb_model $(SUMMARY)
	@rm -f $(BUILD)/tests/vrb_model/results.xml
	@echo "test vrb_model (pytest)"
	@$(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=$(BUILD)/tests/vrb_model/results.xml dv/vrb/model/tests \
	  > $(BUILD)/tests/vrb_model/pytest.log 2>&1; result=$$?; \
	  $(RESULTS) check --name vrb_model --results $(BUILD)/tests/vrb_model/results.xml --exit $$result \
	    --log $(BUILD)/tests/vrb_model/pytest.log --known $(KNOWN_FAILURES) --out $(SUMMARY)/$@.tsv
