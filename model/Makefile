# ============================================================================
# Makefile
# Protocol model build and run
# ============================================================================

BUILD     ?= ../build/model
RUMUR     ?= rumur
CC        ?= cc
CFLAGS    ?= -std=c11 -O2 -mcx16
TIME_MAX  ?= 300

RUMUR_FLAGS := --deadlock-detection stuck --pack-state off --colour off

MODELS := queue_msg queue_msg_sq2 cpl_pipe

.PHONY: all clean $(MODELS)
.SECONDARY:

all: $(MODELS)

# ============================================================================
# Sources
# ============================================================================

$(BUILD):
	mkdir -p $@

$(BUILD)/queue_msg.m: csh_queue_msg.m | $(BUILD)
	cp $< $@

# Same model at two SQ entries, where one command is outstanding at a time
$(BUILD)/queue_msg_sq2.m: csh_queue_msg.m | $(BUILD)
	sed 's/^  SQ_SIZE     : 3;/  SQ_SIZE     : 2;/' $< > $@
	grep -q '^  SQ_SIZE     : 2;' $@

$(BUILD)/cpl_pipe.m: csh_cpl_pipe.m | $(BUILD)
	cp $< $@

# ============================================================================
# Verifiers
# ============================================================================

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) -q $(RUMUR_FLAGS) $< --output $@

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) $< -o $@ -lpthread

# ============================================================================
# Runs
# ============================================================================

# A run fails on any error, deadlock or liveness failure, and on timeout.
$(MODELS): %: $(BUILD)/%.bin
	@echo "model $@: running, limit $(TIME_MAX) s"
	@start=$$(date +%s); \
	timeout $(TIME_MAX) $(BUILD)/$@.bin > $(BUILD)/$@.log 2>&1 < /dev/null; \
	status=$$?; \
	end=$$(date +%s); \
	if [ $$status -eq 124 ]; then \
	  echo "model $@: FAIL, did not finish in $(TIME_MAX) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$@.log; then \
	  echo "model $@: FAIL, see $(BUILD)/$@.log"; \
	  grep -A2 'error trace for' $(BUILD)/$@.log; exit 1; \
	fi; \
	echo "model $@: PASS, $$(grep 'states,' $(BUILD)/$@.log | sed 's/^[[:space:]]*//; s/\.$$//'), $$((end - start)) s wall"

clean:
	rm -f $(addprefix $(BUILD)/,$(addsuffix .m,$(MODELS)) \
	  $(addsuffix .c,$(MODELS)) $(addsuffix .bin,$(MODELS)) \
	  $(addsuffix .log,$(MODELS)))
