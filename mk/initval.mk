# ============================================================================
# initval.mk
# Port logs compared between initial-value seeds
# ============================================================================

INITVAL_TESTS := read_one write_basic perf_rand_read random_mixed
INITVAL_SEED  ?= 90001
INITVAL_DIR   := $(BUILD)/initval
INITVAL_LIST  := $(INITVAL_DIR)/tests.txt
TB_BINARY     := $(BUILD)/tb/V$(TB_TOP)

.PHONY: test-init initval-first

# ----------------------------------------------------------------------------
# Steps shared with gl.mk
# ----------------------------------------------------------------------------
# $(call initval_list,tests,file) writes the first line of each test in the
# top-level list, so each test runs on its first seed
define initval_list
	@mkdir -p $(dir $(2))
	@rm -f $(2)
	@for test in $(1); do \
	  grep -m1 -E "^$$test([[:space:]]|$$)" $(TOP_TESTS) >> $(2) || { \
	    echo "ERROR $$test not found in $(TOP_TESTS)"; exit 1; }; \
	done
endef

# $(call initval_run,list,folder,options) runs the tests of list on the RTL,
# built with the options of make test so that ccache holds its C++; the
# coverage data of these runs stays in the folder
define initval_run
	@mkdir -p $(2)
	@rm -f $(2)/*.log
	@$(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(NPROC) --known /dev/null \
	  --top-timeout $(TOP_TIMEOUT) --tb-flist $(TB_F) --tb-top $(TB_TOP) \
	  --extra-flags "$(COV_FLAGS)" --coverage-dir $(2)/coverage \
	  --top-tests $(1) --top --log-dir $(2) $(3) > $(2)/summary.txt || { \
	  tail -8 $(2)/summary.txt; echo "ERROR a run failed, see $(2)"; exit 1; }
endef

# $(call initval_compare,list,folder,folder,what) fails unless both logs of
# each test passed and hold the same PORTLOG line
define initval_compare
	@status=0; \
	while read -r test rest; do \
	  first=$$(grep -s -m1 "^PORTLOG " $(2)/$$test.log || true); \
	  second=$$(grep -s -m1 "^PORTLOG " $(3)/$$test.log || true); \
	  if ! grep -qsx "TEST PASSED" $(2)/$$test.log || ! grep -qsx "TEST PASSED" $(3)/$$test.log; then \
	    echo "ERROR $(4): $$test did not pass in both runs, see $(2) and $(3)"; status=1; \
	  elif test -z "$$first" -o "$$first" != "$$second"; then \
	    echo "ERROR $(4): $$test port logs differ, '$$first' in $(2), '$$second' in $(3)"; status=1; \
	  else \
	    echo "$(4): $$test $${first#PORTLOG } in both runs"; \
	  fi; \
	done < $(1); \
	exit $$status
endef

# ----------------------------------------------------------------------------
# Initial-value seeds
# ----------------------------------------------------------------------------
# The second run of each test keeps its seed and changes only the seed of the
# initial values. The first run is the log of make test when that is newer
# than the testbench and than every file under rtl and dv, otherwise it is run
# here. Logs are judged before the second runs, because a runner call
# rebuilds the testbench whenever a source is newer.
test-init:
	$(call initval_list,$(INITVAL_TESTS),$(INITVAL_LIST))
	@! grep -qE "^[^[:space:]]+[[:space:]]+$(INITVAL_SEED)([[:space:]]|$$)" $(INITVAL_LIST) || { \
	  echo "ERROR INITVAL_SEED $(INITVAL_SEED) is the seed of a test, choose another"; exit 1; }
	@mkdir -p $(INITVAL_DIR)/first
	@rm -f $(INITVAL_DIR)/first/*.log $(INITVAL_DIR)/rerun.txt
	@while read -r test seed rest; do \
	  label=$$test; \
	  test $$(grep -cE "^$$test([[:space:]]|$$)" $(TOP_TESTS)) -eq 1 || label=$$test.$${seed:-1}; \
	  log=$(BUILD)/test/$$label.log; \
	  if test $$log -nt $(TB_BINARY) && test -z "$$(find rtl dv -newer $$log | head -1)"; then \
	    cp $$log $(INITVAL_DIR)/first/$$test.log; \
	  else \
	    echo "$$test $$seed $$rest" >> $(INITVAL_DIR)/rerun.txt; \
	  fi; \
	done < $(INITVAL_LIST)
	$(call initval_run,$(INITVAL_LIST),$(INITVAL_DIR)/second,--init-seed $(INITVAL_SEED))
	@test ! -f $(INITVAL_DIR)/rerun.txt || $(MAKE) --no-print-directory initval-first
	$(call initval_compare,$(INITVAL_LIST),$(INITVAL_DIR)/first,$(INITVAL_DIR)/second,test-init)

# First runs whose make test log is missing or out of date
initval-first:
	$(call initval_run,$(INITVAL_DIR)/rerun.txt,$(INITVAL_DIR)/first.run)
	@cp $(INITVAL_DIR)/first.run/*.log $(INITVAL_DIR)/first/
