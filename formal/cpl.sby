# ============================================================================
# cpl.sby
# CQ space, phase and record proofs
# ============================================================================

[tasks]
cover         guide_free
cq_prove      prove
records_lists prove lemmas
records_data  prove lemmas
records_bmc
records_cover cover
cq_ctx4       prove
lists_ctx4    prove lemmas_ctx4
data_ctx4     prove lemmas_ctx4
cover_ctx4    cover

[options]
cover: mode cover
cover: depth 40
records_cover: depth 20
cover_ctx4: depth 20
prove: mode prove
cq_prove: depth 4
cq_ctx4: depth 4
lemmas: depth 2
lemmas_ctx4: depth 2
records_bmc: mode bmc
records_bmc: depth 20
timeout 840

[engines]
cover: smtbmc yices
cq_prove: smtbmc yices
cq_ctx4: smtbmc yices
lemmas: smtbmc bitwuzla
lemmas_ctx4: smtbmc bitwuzla
records_bmc: abc bmc3

[script]
cq_prove:      read_slang -I include -f cpl.f csh_formal_ram_sp.v --top csh_cpl_formal
lemmas:        read_slang -D CPL_RECORD_LEMMAS -I include -f cpl.f csh_formal_ram_sp_exact.v --top csh_cpl_formal
records_bmc:   read_slang -I include -f cpl.f csh_formal_ram_sp_exact.v --top csh_cpl_formal
records_cover: read_slang -D CPL_COVER_GUIDE -I include -f cpl.f csh_formal_ram_sp_exact.v --top csh_cpl_formal
guide_free:    read_slang -D CPL_COVER_GUIDE -I include -f cpl.f csh_formal_ram_sp.v --top csh_cpl_formal
cq_ctx4:       read_slang -G NCTX=4 -I include -f cpl.f csh_formal_ram_sp.v --top csh_cpl_formal
lemmas_ctx4:   read_slang -G NCTX=4 -D CPL_RECORD_LEMMAS -I include -f cpl.f csh_formal_ram_sp_exact.v --top csh_cpl_formal
cover_ctx4:    read_slang -G NCTX=4 -D CPL_COVER_GUIDE -I include -f cpl.f csh_formal_ram_sp_exact.v --top csh_cpl_formal
prep -top csh_cpl_formal
flatten
cq_prove:      chformal -remove c:*a_rec_*
cq_ctx4:       chformal -remove c:*a_rec_*
lemmas:        chformal -assert2assume c:*a_cq_* c:*a_sq_* c:*a_lemma_*
lemmas_ctx4:   chformal -assert2assume c:*a_cq_* c:*a_sq_* c:*a_lemma_*
records_lists: chformal -remove c:*a_rec_entry_ids c:*a_rec_entry_status c:*a_rec_lemma_data_*
lists_ctx4:    chformal -remove c:*a_rec_entry_ids c:*a_rec_entry_status c:*a_rec_lemma_data_*
records_data:  chformal -assert2assume c:*a_rec_free_* c:*a_rec_entry_once c:*a_rec_list_* c:*a_rec_order
records_data:  chformal -assert2assume c:*a_rec_link c:*a_rec_lemma_out_* c:*a_rec_lemma_free
records_data:  chformal -assert2assume c:*a_rec_lemma_ctx c:*a_rec_lemma_list*
data_ctx4:     chformal -assert2assume c:*a_rec_free_* c:*a_rec_entry_once c:*a_rec_list_* c:*a_rec_order
data_ctx4:     chformal -assert2assume c:*a_rec_link c:*a_rec_lemma_out_* c:*a_rec_lemma_free
data_ctx4:     chformal -assert2assume c:*a_rec_lemma_ctx c:*a_rec_lemma_list*
records_bmc:   chformal -remove c:*a_cq_* c:*a_sq_* c:*a_lemma_*
memory_map -formal
prove: opt_clean
cover: opt_clean
cover: chformal -assert -remove
records_cover: chformal -cover -remove c:*c_cq_* c:*c_sq_*
cover_ctx4:    chformal -cover -remove c:*c_cq_* c:*c_sq_*
records_bmc:   setundef -undriven -anyseq
records_bmc:   opt -full
records_bmc:   techmap
records_bmc:   opt -fast
setundef -anyseq

[files]
include rtl/include
formal/cpl.f
rtl/common/csh_ffs.v
rtl/common/csh_fifo.v
rtl/common/csh_rr_arb.v
formal/csh_formal_ram_1r1w_cpl.v
rtl/cpl/csh_cpl_attr.v
rtl/cpl/csh_cpl.v
formal/csh_formal_ram_sp.v
formal/csh_formal_ram_sp_exact.v
formal/csh_cpl_props.sv
dv/chk/csh_cpl_formal_binds.sv
formal/csh_cpl_formal.sv
