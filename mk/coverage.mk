# ============================================================================
# coverage.mk
# Line, branch and cover point coverage
# ============================================================================

COV_DIR      = $(BUILD)/coverage
COV_DATA     = $(COV_DIR)/data
COV_EXCLUDE  = dv/coverage/exclusions.txt
COV_FLAGS    = --coverage-line --coverage-user

.PHONY: coverage

# The data comes from make test, whose builds carry coverage. Without results
# of every test from this tree the tests are run here first. Test failures are
# reported by the runner and do not stop the report, which lists the tests
# that left no coverage data.
coverage:
	$(shell mkdir -p $(COV_DIR) $(BUILD)/test)
	$(file >$(UNIT_MANIFEST_FILE),$(UNIT_MANIFEST))
	@$(RUN_TESTS) --unit $(UNIT_MANIFEST_FILE) --top --results $(TEST_RESULTS) --fresh || { \
	  echo "coverage: no test results of this tree, running make test"; \
	  $(MAKE) --no-print-directory test || true; }
	@$(PYTHON) scripts/coverage_report.py --data $(COV_DATA) --out $(COV_DIR) \
	  --unit $(UNIT_MANIFEST_FILE) --top-tests $(TOP_TESTS) --exclusions $(COV_EXCLUDE) \
	  --known-misses dv/coverage/known_misses.txt
