# ============================================================================
# cmd_freelist.sby
# Context free list ownership proof
# ============================================================================

[tasks]
induction
cover

[options]
induction: mode prove
induction: depth 4
cover: mode cover
cover: depth 30
timeout 840
vcd_sim on

[engines]
induction: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I include -f cmd_freelist.f --top csh_cmd_freelist_formal
prep -top csh_cmd_freelist_formal
flatten
setundef -anyseq

[files]
include rtl/include
formal/cmd_freelist.f
rtl/common/csh_fifo.v
rtl/cmd/csh_cmd_freelist.v
formal/csh_formal_ram_sp_exact.v
formal/csh_cmd_freelist_props.sv
dv/chk/csh_cmd_freelist_formal_binds.sv
formal/csh_cmd_freelist_formal.sv
