# ============================================================================
# fetch.sby
# Fetch pointer, slot and in-flight proofs
# ============================================================================

[tasks]
cover
prove  smt
ind    smt
ind_bw
pdr
bmc

[options]
cover: mode cover
cover: depth 40
smt: mode prove
prove: depth 4
ind: depth 2
pdr: mode prove
ind_bw: mode prove
ind_bw: depth 2
bmc: mode bmc
bmc: depth 9
timeout 840

[engines]
cover: smtbmc yices
smt: smtbmc yices
pdr: abc pdr
bmc: smtbmc yices
ind_bw: smtbmc bitwuzla

[script]
read_slang -I include -f fetch.f --top csh_fetch_formal
prep -top csh_fetch_formal
flatten
memory_map -formal
opt_clean
pdr: techmap
pdr: opt -fast
setundef -anyseq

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
dv/chk/csh_fetch_formal_binds.sv
formal/csh_fetch_formal.sv
