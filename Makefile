# ============================================================================
# Makefile
# Lint, elaboration and test targets
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c

NPROC       := $(shell nproc 2>/dev/null || echo 1)
BUILD       := build
PYTHON      ?= python3

TOP         := csh_nvme
TOP_F       := rtl/csh_nvme.f
MACRO_F     := rtl/csh_macros_sim.f
WAIVERS     := $(sort $(wildcard rtl/lint/*.vlt))
INCDIR      := +incdir+rtl/include

TB_F        := dv/tb/tb.f
TB_TOP      ?= csh_tb_top
TOP_TESTS   := dv/tests/top_tests.txt
KNOWN       := dv/tests/known_issues.txt
UNIT_TIMEOUT ?= 300
TOP_TIMEOUT  ?= 600

VERILATOR_LINT := verilator --lint-only -Wall $(WAIVERS)
SLANG_LINT     := slang -q -Werror

.PHONY: all lint lint-tools lint-top lint-common elab test test-unit test-top model clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Each common block is also linted alone, the RAM wrappers once per tiling case
COMMON_DIR := rtl/common

define lint_block
	@echo "lint: $(1) $(3)"
	$(VERILATOR_LINT) $(INCDIR) $(2) --top-module $(1) $(3)
	$(SLANG_LINT) $(INCDIR) $(2) --top $(1) $(subst -G,-G ,$(3))

endef

lint: lint-tools lint-top lint-common
	@echo "lint: all file lists clean"

lint-tools:
	@test -f rtl/lint/csh_waivers.vlt || { echo "ERROR rtl/lint/csh_waivers.vlt missing"; exit 1; }
	@for tool in verilator slang; do \
	  command -v $$tool >/dev/null || { echo "ERROR $$tool not found on PATH"; exit 1; }; \
	done

lint-top: lint-tools
	@for flist in $(TOP_F) $(MACRO_F); do \
	  test -f $$flist || { echo "ERROR file list $$flist missing"; exit 1; }; \
	done
	@echo "lint: $(TOP) from $(TOP_F)"
	$(VERILATOR_LINT) -f $(TOP_F) -f $(MACRO_F) --top-module $(TOP)
	$(SLANG_LINT) -f $(TOP_F) -f $(MACRO_F) --top $(TOP)

lint-common: lint-tools
	@test -f $(MACRO_F) || { echo "ERROR file list $(MACRO_F) missing"; exit 1; }
	$(call lint_block,csh_fifo,$(COMMON_DIR)/csh_fifo.v,)
	$(call lint_block,csh_fifo,$(COMMON_DIR)/csh_fifo.v,-GDEPTH=3)
	$(call lint_block,csh_skid,$(COMMON_DIR)/csh_skid.v,)
	$(call lint_block,csh_ffs,$(COMMON_DIR)/csh_ffs.v,-GWIDTH=64)
	$(call lint_block,csh_rr_arb,$(COMMON_DIR)/csh_rr_arb.v,)
	$(call lint_block,csh_rr_arb,$(COMMON_DIR)/csh_rr_arb.v,-GNUM=64)
	$(call lint_block,csh_ram_sp,$(COMMON_DIR)/csh_ram_sp.v $(COMMON_DIR)/csh_ram_sp_macro.v -f $(MACRO_F),)
	$(call lint_block,csh_ram_sp,$(COMMON_DIR)/csh_ram_sp.v $(COMMON_DIR)/csh_ram_sp_macro.v -f $(MACRO_F),-GDEPTH=600 -GWIDTH=600 -GSHAPE=1)
	$(call lint_block,csh_ram_1r1w,$(COMMON_DIR)/csh_ram_1r1w.v $(COMMON_DIR)/csh_ram_1r1w_macro.v -f $(MACRO_F),)
	$(call lint_block,csh_ram_1r1w,$(COMMON_DIR)/csh_ram_1r1w.v $(COMMON_DIR)/csh_ram_1r1w_macro.v -f $(MACRO_F),-GDEPTH=100 -GWIDTH=224 -GSHAPE=18)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab:
	@command -v yosys >/dev/null || { echo "ERROR yosys not found on PATH"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@TMPDIR=/tmp ELAB_FLIST=$(TOP_F) ELAB_TOP=$(TOP) \
	  yosys -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl >/dev/null 2>&1 || { \
	  grep -iE "^(error|warning)|ERROR" $(BUILD)/elab/yosys.log | head -20; \
	  echo "ERROR elab failed, see $(BUILD)/elab/yosys.log"; exit 1; }
	@echo "elab: $(TOP) has no latch, loop, undriven or multiply driven net"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A unit adds dv/unit/<unit>/unit.mk, which appends test names to UNIT_TESTS
# and sets <name>_TOP, <name>_FLIST and optionally <name>_FLAGS, <name>_SEED
# and <name>_ARGS (plusargs). Test names must be unique and carry the unit name.
UNIT_TESTS :=
UNIT_MK    := $(sort $(wildcard dv/unit/*/unit.mk))
include $(UNIT_MK)

define newline


endef

UNIT_MANIFEST_FILE := $(BUILD)/test/unit_tests.txt
UNIT_MANIFEST := $(foreach t,$(UNIT_TESTS),$(t)|$($(t)_TOP)|$($(t)_FLIST)|$($(t)_FLAGS)|$($(t)_SEED)|$($(t)_ARGS)$(newline))

RUN_TESTS := $(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(NPROC) \
  --known $(KNOWN) --unit-timeout $(UNIT_TIMEOUT) --top-timeout $(TOP_TIMEOUT) \
  --tb-flist $(TB_F) --tb-top $(TB_TOP) --top-tests $(TOP_TESTS)

# One runner call covers test-unit and test-top, so the summary is one table
test:
	$(shell mkdir -p $(BUILD)/test)
	$(file >$(UNIT_MANIFEST_FILE),$(UNIT_MANIFEST))
	@$(RUN_TESTS) --unit $(UNIT_MANIFEST_FILE) --top

test-unit:
	$(shell mkdir -p $(BUILD)/test)
	$(file >$(UNIT_MANIFEST_FILE),$(UNIT_MANIFEST))
	@$(RUN_TESTS) --unit $(UNIT_MANIFEST_FILE)

test-top:
	@$(RUN_TESTS) --top

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------
model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)/unit $(BUILD)/tb $(BUILD)/test $(BUILD)/elab
