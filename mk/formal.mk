# ============================================================================
# formal.mk
# SymbiYosys proofs at small sizes
# ============================================================================

# Each proof names its sby file and task, and the engine and depth it reports.
# A proof that ends in anything but PASS, a timeout included, fails the target.
# A cover task passes only when every cover point is reached within its depth.
# The longest runs are listed first so that they start first.
BUILD          ?= build
FORMAL_DIR     := formal
FORMAL_MK      := $(lastword $(MAKEFILE_LIST))
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_JOBS    ?= 7
FORMAL_TIMEOUT ?= 900

FORMAL_PROOFS :=

FORMAL_PROOFS += fetch_ptr
fetch_ptr_SBY    := fetch_ptr.sby
fetch_ptr_TASK   := prove
fetch_ptr_ENGINE := smtbmc_k-induction
fetch_ptr_DEPTH  := unbounded

FORMAL_PROOFS += fetch_ring
fetch_ring_SBY    := fetch_ring.sby
fetch_ring_TASK   := prove
fetch_ring_ENGINE := smtbmc_k-induction
fetch_ring_DEPTH  := unbounded

FORMAL_PROOFS += cpl_records
cpl_records_SBY    := cpl.sby
cpl_records_TASK   := records_bmc
cpl_records_ENGINE := abc_bmc3
cpl_records_DEPTH  := 20

FORMAL_PROOFS += cmd_cover
cmd_cover_SBY    := cmd.sby
cmd_cover_TASK   := cover
cmd_cover_ENGINE := smtbmc_cover
cmd_cover_DEPTH  := 34

FORMAL_PROOFS += cmd_owner
cmd_owner_SBY    := cmd.sby
cmd_owner_TASK   := owner_bmc
cmd_owner_ENGINE := smtbmc_bmc
cmd_owner_DEPTH  := 26

FORMAL_PROOFS += cmd_freelist
cmd_freelist_SBY    := cmd_freelist.sby
cmd_freelist_TASK   := induction
cmd_freelist_ENGINE := smtbmc_k-induction
cmd_freelist_DEPTH  := unbounded

FORMAL_PROOFS += cmd_freelist_cover
cmd_freelist_cover_SBY    := cmd_freelist.sby
cmd_freelist_cover_TASK   := cover
cmd_freelist_cover_ENGINE := smtbmc_cover
cmd_freelist_cover_DEPTH  := 30

FORMAL_PROOFS += cmd_stamp
cmd_stamp_SBY    := cmd_stamp.sby
cmd_stamp_TASK   := induction
cmd_stamp_ENGINE := smtbmc_k-induction
cmd_stamp_DEPTH  := unbounded

FORMAL_PROOFS += cmd_stamp_cover
cmd_stamp_cover_SBY    := cmd_stamp.sby
cmd_stamp_cover_TASK   := cover
cmd_stamp_cover_ENGINE := smtbmc_cover
cmd_stamp_cover_DEPTH  := 12

FORMAL_PROOFS += prp_map
prp_map_SBY    := prp_map.sby
prp_map_TASK   := map_bmc
prp_map_ENGINE := smtbmc_bmc
prp_map_DEPTH  := 16

FORMAL_PROOFS += prp_map_cover
prp_map_cover_SBY    := prp_map.sby
prp_map_cover_TASK   := cover
prp_map_cover_ENGINE := smtbmc_cover
prp_map_cover_DEPTH  := 18

FORMAL_PROOFS += cpl_cover
cpl_cover_SBY    := cpl.sby
cpl_cover_TASK   := cover
cpl_cover_ENGINE := smtbmc_cover
cpl_cover_DEPTH  := 40

FORMAL_PROOFS += prp_chain_cover
prp_chain_cover_SBY    := prp_map.sby
prp_chain_cover_TASK   := chain_cover
prp_chain_cover_ENGINE := smtbmc_cover
prp_chain_cover_DEPTH  := 32

FORMAL_PROOFS += fetch_bmc
fetch_bmc_SBY    := fetch.sby
fetch_bmc_TASK   := bmc
fetch_bmc_ENGINE := smtbmc_bmc
fetch_bmc_DEPTH  := 9

FORMAL_PROOFS += fetch_ring_cover
fetch_ring_cover_SBY    := fetch_ring.sby
fetch_ring_cover_TASK   := cover
fetch_ring_cover_ENGINE := smtbmc_cover
fetch_ring_cover_DEPTH  := 16

FORMAL_PROOFS += fetch_cover
fetch_cover_SBY    := fetch.sby
fetch_cover_TASK   := cover_offer
fetch_cover_ENGINE := smtbmc_cover
fetch_cover_DEPTH  := 15

FORMAL_PROOFS += fetch_ptr_cover
fetch_ptr_cover_SBY    := fetch_ptr.sby
fetch_ptr_cover_TASK   := cover
fetch_ptr_cover_ENGINE := smtbmc_cover
fetch_ptr_cover_DEPTH  := 15

FORMAL_PROOFS += cpl_cq
cpl_cq_SBY    := cpl.sby
cpl_cq_TASK   := cq_prove
cpl_cq_ENGINE := smtbmc_k-induction
cpl_cq_DEPTH  := unbounded

FORMAL_PROOFS += dma_rd_tags
dma_rd_tags_SBY    := dma_rd.sby
dma_rd_tags_TASK   := induction
dma_rd_tags_ENGINE := smtbmc_k-induction
dma_rd_tags_DEPTH  := unbounded

FORMAL_PROOFS += dma_rd_cover
dma_rd_cover_SBY    := dma_rd.sby
dma_rd_cover_TASK   := cover
dma_rd_cover_ENGINE := smtbmc_cover
dma_rd_cover_DEPTH  := 70

FORMAL_PROOFS += dma_rd_split
dma_rd_split_SBY    := dma_rd_split.sby
dma_rd_split_TASK   := induction
dma_rd_split_ENGINE := smtbmc_k-induction
dma_rd_split_DEPTH  := unbounded

FORMAL_PROOFS += prp_segments
prp_segments_SBY    := prp.sby
prp_segments_TASK   := prove
prp_segments_ENGINE := smtbmc_k-induction
prp_segments_DEPTH  := unbounded

FORMAL_PROOFS += cpl_records_cover
cpl_records_cover_SBY    := cpl.sby
cpl_records_cover_TASK   := records_cover
cpl_records_cover_ENGINE := smtbmc_cover
cpl_records_cover_DEPTH  := 20

FORMAL_PROOFS += cpl_cq_ctx4
cpl_cq_ctx4_SBY    := cpl.sby
cpl_cq_ctx4_TASK   := cq_ctx4
cpl_cq_ctx4_ENGINE := smtbmc_k-induction
cpl_cq_ctx4_DEPTH  := unbounded

FORMAL_PROOFS += cpl_lists_ctx4
cpl_lists_ctx4_SBY    := cpl.sby
cpl_lists_ctx4_TASK   := lists_ctx4
cpl_lists_ctx4_ENGINE := smtbmc_k-induction
cpl_lists_ctx4_DEPTH  := unbounded

FORMAL_PROOFS += cpl_data_ctx4
cpl_data_ctx4_SBY    := cpl.sby
cpl_data_ctx4_TASK   := data_ctx4
cpl_data_ctx4_ENGINE := smtbmc_k-induction
cpl_data_ctx4_DEPTH  := unbounded

FORMAL_PROOFS += cpl_cover_ctx4
cpl_cover_ctx4_SBY    := cpl.sby
cpl_cover_ctx4_TASK   := cover_ctx4
cpl_cover_ctx4_ENGINE := smtbmc_cover
cpl_cover_ctx4_DEPTH  := 20

FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_PROOFS)))

.PHONY: formal formal-tools formal-proofs

formal: formal-tools
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -f $(FORMAL_MK) -k -j$(FORMAL_JOBS) BUILD=$(BUILD) formal-proofs || true
	@pass=0; fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  line=$$(cat $(FORMAL_BUILD)/$$proof.result 2>/dev/null || echo "$$proof - - ERROR"); \
	  echo "$$line" | awk '{ printf "formal: %-18s %-20s %-10s %s\n", $$1, $$2, $$3, $$4 }'; \
	  case "$$line" in *" PASS") pass=$$((pass + 1)) ;; *) fail=$$((fail + 1)) ;; esac; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

formal-tools:
	@for tool in sby yosys yosys-abc yices-smt2; do \
	  command -v $$tool >/dev/null || { echo "ERROR $$tool not found on PATH"; exit 1; }; \
	done

formal-proofs: $(FORMAL_RESULTS)

# Each sby file stops its engines after 420 s (840 s for cmd, cmd_freelist,
# prp_map, cpl and the fetch files), and the outer timeout only catches a
# hung tool. An ERROR means the proof could not run, so it fails.
$(FORMAL_BUILD)/%.result:
	@mkdir -p $(FORMAL_BUILD)
	@TMPDIR=/tmp timeout --kill-after=10 $(FORMAL_TIMEOUT) sby -f $(FORMAL_DIR)/$($*_SBY) -d $(FORMAL_BUILD)/$* \
	  $($*_TASK) > $(FORMAL_BUILD)/$*.log 2>&1 || true
	@status=$$(grep -oE 'DONE \((PASS|FAIL|UNKNOWN|TIMEOUT|ERROR)' $(FORMAL_BUILD)/$*.log | tail -1 | \
	  sed 's/DONE (//'); \
	case "$$status" in PASS|FAIL) ;; ERROR) status=FAIL ;; *) status=UNKNOWN ;; esac; \
	echo "$* $($*_ENGINE) $($*_DEPTH) $$status" > $@
