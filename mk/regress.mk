# ============================================================================
# regress.mk
# Random-test regression over further seeds
# ============================================================================

SEEDS        ?= 20
SEED0        ?= 1000
REGRESS_TEST := random_mixed
REGRESS_DIR  := $(BUILD)/regress
REGRESS_LIST := $(REGRESS_DIR)/tests.txt

.PHONY: regress

# Runs outside CI. The testbench build and the logs are shared with test-top,
# so the build carries the same coverage options, and the data goes to its own
# folder to keep it out of make coverage.
regress:
	@mkdir -p $(REGRESS_DIR)
	@seq $(SEED0) $$(( $(SEED0) + $(SEEDS) - 1 )) | sed 's/^/$(REGRESS_TEST) /' > $(REGRESS_LIST)
	@status=0; \
	$(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(NPROC) --known $(KNOWN) \
	  --top-timeout $(TOP_TIMEOUT) --tb-flist $(TB_F) --tb-top $(TB_TOP) \
	  --top-tests $(REGRESS_LIST) --seed-labels --top --extra-flags "$(COV_FLAGS)" \
	  --coverage-dir $(REGRESS_DIR)/coverage > $(REGRESS_DIR)/summary.txt || status=$$?; \
	grep -E "^[0-9]+ (passed|known)" $(REGRESS_DIR)/summary.txt || tail -5 $(REGRESS_DIR)/summary.txt; \
	failed=0; \
	for seed in $$(seq $(SEED0) $$(( $(SEED0) + $(SEEDS) - 1 ))); do \
	  log=$(BUILD)/test/$(REGRESS_TEST).$$seed.log; \
	  if ! grep -qx "TEST PASSED" $$log 2>/dev/null; then \
	    failed=$$((failed + 1)); \
	    first=$$(grep -m1 -E "^(ERROR|%Error|%Fatal)" $$log 2>/dev/null || echo "no pass line, see $$log"); \
	    echo "FAIL seed $$seed: $$first"; \
	  fi; \
	done; \
	echo "regress: $$failed of $(SEEDS) seeds failed from seed $(SEED0), table in $(REGRESS_DIR)/summary.txt"; \
	if [ $$failed -ne 0 ]; then exit 1; fi; exit $$status
