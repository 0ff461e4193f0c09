# ============================================================================
# cpl.sby
# CQ space, phase and record proofs
# ============================================================================

[tasks]
cover
cq_prove     cq prove
records_prove records prove
records_bmc  records bmc

[options]
cover: mode cover
cover: depth 40
prove: mode prove
prove: depth 4
records_prove: depth 2
bmc: mode bmc
records_bmc: depth 12
timeout 840

[engines]
cover: smtbmc yices
bmc: smtbmc yices
prove: smtbmc yices

[script]
cq:      read_slang -I include -f cpl.f csh_formal_ram_sp.v --top csh_cpl_formal
records: read_slang -D CPL_RECORD_LEMMAS -I include -f cpl.f csh_formal_ram_sp_exact.v --top csh_cpl_formal
cover:   read_slang -D CPL_COVER_GUIDE -I include -f cpl.f csh_formal_ram_sp.v --top csh_cpl_formal
prep -top csh_cpl_formal
flatten
cq:      chformal -remove c:*a_rec_*
records: chformal -assert2assume c:*a_cq_* c:*a_sq_* c:*a_lemma_*
cover: memory_map -formal
prove: memory_map -formal
bmc: memory_map -formal
prove: opt_clean
cover: opt_clean
cover: chformal -assert -remove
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
