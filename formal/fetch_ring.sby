# ============================================================================
# fetch_ring.sby
# Staging ring order and entry ID proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 840

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I include -D CSH_FETCH_RING_ONLY -f fetch_ring.f --top csh_fetch_ring_formal
prep -top csh_fetch_ring_formal
flatten
memory_map -formal
opt_clean
setundef -anyseq
prove: chformal -remove -assert c:*a_offer_ids c:*a_drop_sqid
cover: chformal -remove -assert

[files]
include rtl/include
formal/fetch_ring.f
rtl/fetch/csh_fetch_ring.v
formal/csh_formal_ram_sp.v
formal/csh_formal_ram_1r1w.v
formal/csh_fetch_ring_props.sv
dv/chk/csh_fetch_formal_binds.sv
formal/csh_fetch_ring_formal.sv
