# ============================================================================
# coverage.mk
# Line, branch and cover point coverage
# ============================================================================

COV_DIR      = $(BUILD)/coverage
COV_DATA     = $(COV_DIR)/data
COV_MANIFEST = $(COV_DIR)/unit_tests.txt
COV_EXCLUDE  = dv/coverage/exclusions.txt
COV_FLAGS    = --coverage-line --coverage-user

.PHONY: coverage

# Every testbench is built again with coverage, so the test builds stay fast.
# Test failures are reported by the runner and do not stop the report, which
# lists the tests that left no coverage data.
coverage:
	$(shell mkdir -p $(COV_DIR))
	$(file >$(COV_MANIFEST),$(UNIT_MANIFEST))
	@rm -rf $(COV_DATA)
	@$(PYTHON) scripts/run_tests.py --build $(COV_DIR) --jobs $(NPROC) \
	  --known $(KNOWN) --unit-timeout $(UNIT_TIMEOUT) --top-timeout $(TOP_TIMEOUT) \
	  --tb-flist $(TB_F) --tb-top $(TB_TOP) --top-tests $(TOP_TESTS) \
	  --unit $(COV_MANIFEST) --top \
	  --extra-flags "$(COV_FLAGS)" --coverage-dir $(COV_DATA) || true
	@$(PYTHON) scripts/coverage_report.py --data $(COV_DATA) --out $(COV_DIR) \
	  --unit $(COV_MANIFEST) --top-tests $(TOP_TESTS) --exclusions $(COV_EXCLUDE) \
	  --known-misses dv/coverage/known_misses.txt
