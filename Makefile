# ============================================================================
# Makefile
# Lint, test, coverage, formal, mutant and synthesis targets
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

TEST_RESULTS       := $(BUILD)/test/results.txt

# Every testbench is built with coverage, so one run gives the results and the
# data of make coverage. ccache keeps the generated C++ that a later build
# (mutant copies, regress) shares with these.
RUN_TESTS = $(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(NPROC) \
  --known $(KNOWN) --unit-timeout $(UNIT_TIMEOUT) --top-timeout $(TOP_TIMEOUT) \
  --tb-flist $(TB_F) --tb-top $(TB_TOP) --top-tests $(TOP_TESTS) \
  --extra-flags "$(COV_FLAGS)" --coverage-dir $(COV_DATA)

OBJCACHE   ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

# One runner call covers test-unit and test-top, so the summary is one table.
# The initial-value comparison (mk/initval.mk) follows and takes the logs of
# this run as its first runs.
test:
	$(shell mkdir -p $(BUILD)/test)
	$(file >$(UNIT_MANIFEST_FILE),$(UNIT_MANIFEST))
	@rm -rf $(COV_DATA) $(TEST_RESULTS)
	@status=0; \
	$(RUN_TESTS) --unit $(UNIT_MANIFEST_FILE) --top --results $(TEST_RESULTS) || status=1; \
	$(MAKE) --no-print-directory test-init || status=1; \
	exit $$status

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

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Runs the active rows of dv/mutants/mutants.tsv, or the rows named in MUTANTS,
# each on its own copy of the tree. A row with a config dv/mutants/<id>.eqy is
# also proved equivalent to the unchanged RTL by eqy.
.PHONY: mutants mutants-eqy

MUTANTS         ?=
MUTANT_MANIFEST := $(BUILD)/mutants/unit_tests.txt
MUTANT_PROOFS   := $(basename $(notdir $(wildcard dv/mutants/*.eqy)))
MUTANT_EQY      := $(if $(MUTANTS),$(filter $(MUTANTS),$(MUTANT_PROOFS)),$(MUTANT_PROOFS))
MUTANT_PROVE     = $(PYTHON) scripts/mutants.py prove $(MUTANT_EQY) --work $(BUILD)/mutants --jobs $(NPROC)

# A failed proof does not stop the runs, but it fails the target
mutants:
	$(shell mkdir -p $(BUILD)/mutants)
	$(file >$(MUTANT_MANIFEST),$(UNIT_MANIFEST))
	@status=0; \
	$(if $(MUTANT_EQY),$(MUTANT_PROVE) || status=1;) \
	$(PYTHON) scripts/mutants.py run $(MUTANTS) --manifest $(MUTANT_MANIFEST) --work $(BUILD)/mutants \
	  --jobs $(NPROC) --timeout $(TOP_TIMEOUT) --top-tests $(TOP_TESTS) \
	  --tb-flist $(TB_F) --tb-top $(TB_TOP) --results $(TEST_RESULTS) \
	  --extra-flags "$(COV_FLAGS)" || status=1; \
	exit $$status

mutants-eqy:
	$(if $(MUTANT_EQY),@$(MUTANT_PROVE),$(error no eqy config for the rows in MUTANTS))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The flow scripts live outside the project and are found through FLOW_HOME
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_WORK    := $(BUILD)/syn
SYN_STAGE   := asap7/$(TOP)/base
SYN_REPORTS := $(SYN_WORK)/reports/$(SYN_STAGE)
SYN_RESULTS := $(SYN_WORK)/results/$(SYN_STAGE)
SYN_LOGS    := $(SYN_WORK)/logs/$(SYN_STAGE)
SYN_FLOW     = TMPDIR=/tmp NUM_CORES=$(NPROC) $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(abspath $(SYN_WORK))

.PHONY: synth

# Synthesis always starts clean, so the figures belong to the current RTL
synth:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { \
	  echo "ERROR FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@echo "synth: $(TOP) on ASAP7, flow log in $(SYN_WORK)/flow.log"
	@{ $(SYN_FLOW) clean_synth && rm -f $(SYN_LOGS)/synth_timing.log && \
	   $(SYN_FLOW) synth && \
	   $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=synth_timing; \
	 } > $(SYN_WORK)/flow.log 2>&1 || { \
	  tail -20 $(SYN_WORK)/flow.log; echo "ERROR synthesis flow failed, see $(SYN_WORK)/flow.log"; exit 1; }
	@libs=$$($(SYN_FLOW) -s print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS://p'); \
	$(PYTHON) scripts/synth_report.py --design $(TOP) \
	  --stat $(SYN_REPORTS)/synth_stat.txt \
	  --netlist $(SYN_RESULTS)/1_2_yosys.v \
	  --timing-log $(SYN_LOGS)/synth_timing.log \
	  --timing-report $(SYN_REPORTS)/synth_timing.rpt \
	  --yosys-logs $(SYN_LOGS)/1_1_yosys_canonicalize.log $(SYN_LOGS)/1_2_yosys.log \
	  --macro-libs $$libs

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The full block is about 126,000 cells, more than one flow run fits in the
# memory of the machines here, so each unit is laid out alone from the same
# config and SDC. csh_dma is laid out as its read and write movers and the
# return and error arbiters between them (csh_dma_ret).
PNR_UNITS ?= csh_regs csh_qctx csh_fetch csh_cmd csh_prp csh_dma_rd csh_dma_wr \
             csh_dma_ret csh_be csh_cpl csh_irq csh_fw
PNR_WORK  := $(abspath $(BUILD)/pnr)
# $(call PNR_FLOW,unit,work root) calls the flow for one unit in its own folder
PNR_FLOW   = TMPDIR=/tmp NUM_CORES=$(NPROC) $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(2)/$(1) PNR_UNIT=$(1)

.PHONY: pnr pnr-report port-parts

# Port parts of each unit on its synthesized netlist, before layout
PARTS_WORK := $(abspath $(BUILD)/parts)

port-parts:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { \
	  echo "ERROR FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(PARTS_WORK)
	@for unit in $(PNR_UNITS); do \
	  echo "port-parts: $$unit, flow log in $(PARTS_WORK)/$$unit.log"; \
	  { $(call PNR_FLOW,$$unit,$(PARTS_WORK)) clean_synth && \
	    $(call PNR_FLOW,$$unit,$(PARTS_WORK)) synth && \
	    $(call PNR_FLOW,$$unit,$(PARTS_WORK)) run \
	      RUN_SCRIPT=$(abspath syn/unit_parts.tcl) RUN_LOG_NAME_STEM=unit_parts; \
	  } > $(PARTS_WORK)/$$unit.log 2>&1 || { tail -20 $(PARTS_WORK)/$$unit.log; \
	    echo "ERROR flow failed for $$unit, see $(PARTS_WORK)/$$unit.log"; exit 1; }; \
	  grep -q "^unit_parts port worst out" $(PARTS_WORK)/$$unit.log || { \
	    echo "ERROR no port parts for $$unit in $(PARTS_WORK)/$$unit.log"; exit 1; }; \
	  grep "^unit_parts" $(PARTS_WORK)/$$unit.log > $(PARTS_WORK)/$$unit.parts; \
	done

# Units run one after another, because one run takes most of the memory
pnr:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { \
	  echo "ERROR FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit, flow log in $(PNR_WORK)/$$unit.log"; \
	  { $(call PNR_FLOW,$$unit,$(PNR_WORK)) clean_all && $(call PNR_FLOW,$$unit,$(PNR_WORK)) finish && \
	    $(call PNR_FLOW,$$unit,$(PNR_WORK)) run RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=pnr_timing; \
	  } > $(PNR_WORK)/$$unit.log 2>&1 || { tail -20 $(PNR_WORK)/$$unit.log; \
	    echo "ERROR flow failed for $$unit, see $(PNR_WORK)/$$unit.log"; exit 1; }; \
	done
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@$(PYTHON) scripts/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS)

# ----------------------------------------------------------------------------
# Coverage and formal
# ----------------------------------------------------------------------------
include mk/coverage.mk
include mk/formal.mk
include mk/regress.mk
include mk/initval.mk

# ----------------------------------------------------------------------------
# Gate-level checks
# ----------------------------------------------------------------------------
include mk/gl.mk
