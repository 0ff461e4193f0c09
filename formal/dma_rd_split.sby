# ============================================================================
# dma_rd_split.sby
# Read chunk split proof
# ============================================================================

[tasks]
cover
induction

[options]
cover: mode cover
cover: depth 40
induction: mode prove
induction: depth 6
timeout 420
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -I include -f dma_rd_split.f --top csh_dma_rd_split_formal
prep -top csh_dma_rd_split_formal
flatten
setundef -anyseq

[files]
include rtl/include
formal/dma_rd_split.f
rtl/common/csh_ffs.v
rtl/common/csh_fifo.v
rtl/common/csh_rr_arb.v
rtl/dma/csh_dma_rd_chunk.v
rtl/dma/csh_dma_rd_tag.v
formal/csh_dma_rd_split_props.sv
dv/chk/csh_dma_rd_formal_binds.sv
formal/csh_dma_rd_props.sv
formal/csh_dma_rd_split_formal.sv
