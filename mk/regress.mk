# ============================================================================
# regress.mk
# Random-test regression over further seeds
# ============================================================================

SEEDS        ?= 20
SEED0        ?= 1000
REGRESS_TEST ?= random_mixed
REGRESS_DIR  := $(BUILD)/regress
REGRESS_LIST := $(REGRESS_DIR)/tests.txt

.PHONY: regress

# Runs outside CI. The testbench build is shared with test-top, so it carries
# the same coverage options, while the logs and the data go to folders of
# their own to keep them apart from make test and make coverage. The runner's
# table decides each seed, and every row that is not a pass is printed.
regress:
	@mkdir -p $(REGRESS_DIR)/logs
	@seq $(SEED0) $$(( $(SEED0) + $(SEEDS) - 1 )) | sed 's/^/$(REGRESS_TEST) /' > $(REGRESS_LIST)
	@status=0; \
	$(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(NPROC) --known $(KNOWN) \
	  --top-timeout $(TOP_TIMEOUT) --tb-flist $(TB_F) --tb-top $(TB_TOP) \
	  --top-tests $(REGRESS_LIST) --seed-labels --top --extra-flags "$(COV_FLAGS)" \
	  --log-dir $(REGRESS_DIR)/logs --coverage-dir $(REGRESS_DIR)/coverage \
	  > $(REGRESS_DIR)/summary.txt || status=1; \
	awk '$$1 ~ /^$(REGRESS_TEST)\.[0-9]+$$/ && $$3 != "PASS" { print "FAIL seed " substr($$1, index($$1, ".") + 1) ": " $$0 }' \
	  $(REGRESS_DIR)/summary.txt; \
	grep -E "^[0-9]+ passed, [0-9]+ failed" $(REGRESS_DIR)/summary.txt || { \
	  tail -5 $(REGRESS_DIR)/summary.txt; echo "ERROR no summary line in $(REGRESS_DIR)/summary.txt"; status=1; }; \
	echo "regress: $(REGRESS_TEST) on $(SEEDS) seeds from $(SEED0), logs in $(REGRESS_DIR)/logs, table in $(REGRESS_DIR)/summary.txt"; \
	exit $$status
