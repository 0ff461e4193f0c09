# ============================================================================
# dma_rd.sby
# Host read tag bound proof
# ============================================================================

[tasks]
cover
pdr
induction

[options]
cover: mode cover
cover: depth 70
~cover: mode prove
timeout 420
vcd_sim on
induction: depth 8

[engines]
pdr: abc pdr
induction: smtbmc yices
cover: smtbmc bitwuzla

[script]
~cover: read_slang -I include -f dma_rd.f --top csh_dma_rd_formal
cover: read_slang -I include -D CSH_COVER_STREAM -f dma_rd.f --top csh_dma_rd_formal
prep -top csh_dma_rd_formal
flatten
pdr: memory_map -formal
pdr: opt_clean
pdr: techmap
pdr: opt -fast
setundef -anyseq

[files]
include rtl/include
formal/dma_rd.f
rtl/common/csh_ffs.v
rtl/common/csh_rr_arb.v
rtl/common/csh_fifo.v
rtl/dma/csh_dma_rd_chunk.v
rtl/dma/csh_dma_rd_tag.v
formal/csh_dma_rd_props.sv
formal/csh_dma_rd_split_props.sv
dv/chk/csh_dma_rd_formal_binds.sv
formal/csh_dma_rd_formal.sv
