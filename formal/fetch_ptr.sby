# ============================================================================
# fetch_ptr.sby
# Fetch pointer proof over the reference staging ring
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 15
timeout 840

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I include -D CSH_FETCH_RING_REFERENCE -f fetch_ptr.f --top csh_fetch_ptr_formal
prep -top csh_fetch_ptr_formal
flatten
memory_map -formal
opt_clean
setundef -anyseq
prove: chformal -remove -assert c:*a_slot_head
cover: chformal -remove -assert
cover: chformal -remove -cover c:*c_head_wrap_twice

[files]
include rtl/include
formal/fetch_ptr.f
rtl/common/csh_fifo.v
rtl/common/csh_ffs.v
rtl/common/csh_rr_arb.v
rtl/fetch/csh_fetch_arb.v
formal/csh_formal_fetch_ring.v
rtl/fetch/csh_fetch_row.v
rtl/fetch/csh_fetch.v
formal/csh_formal_ram_1r1w.v
formal/csh_fetch_props.sv
dv/chk/csh_fetch_formal_binds.sv
formal/csh_fetch_ptr_formal.sv
