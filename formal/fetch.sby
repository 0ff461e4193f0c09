# ============================================================================
# fetch.sby
# Fetch pointer order and in-flight count proofs
# ============================================================================

[tasks]
cover
inflight_ind   inflight ind
head_tail_pdr  head_tail pdr
inflight_pdr   inflight pdr
head_tail_bmc  head_tail bmc
inflight_bmc   inflight bmc

[options]
cover: mode cover
cover: depth 30
pdr: mode prove
bmc: mode bmc
bmc: depth 10
ind: mode prove
ind: depth 6
timeout 420

[engines]
cover: smtbmc yices
pdr: abc pdr
bmc: smtbmc yices
ind: smtbmc yices

[script]
read_slang -I include -f fetch.f --top csh_fetch_formal
prep -top csh_fetch_formal
flatten
memory_map -formal
opt_clean
techmap
opt -fast
setundef -anyseq
head_tail: chformal -remove c:*a_idle_*
inflight:  chformal -remove c:*a_head_ptr_tail c:*a_ptr_range c:*a_slot_head

[files]
include rtl/include
formal/fetch.f
rtl/common/csh_fifo.v
rtl/common/csh_ffs.v
rtl/common/csh_rr_arb.v
rtl/fetch/csh_fetch_arb.v
rtl/fetch/csh_fetch_ring.v
rtl/fetch/csh_fetch.v
formal/csh_formal_ram_sp.v
formal/csh_formal_ram_1r1w.v
formal/csh_fetch_props.sv
formal/csh_fetch_formal.sv
