# ============================================================================
# prp.sby
# Chunk segment shape proof
# ============================================================================

[tasks]
prove
cover

[options]
cover: mode cover
cover: depth 16
~cover: mode prove
timeout 420
vcd_sim on
prove: depth 10

[engines]
smtbmc yices

[script]
read_slang -I include -f prp.f --top csh_prp_formal
prep -top csh_prp_formal
flatten
setundef -anyseq

[files]
include rtl/include
formal/prp.f
rtl/prp/csh_prp_lookup.v
formal/csh_prp_props.sv
dv/chk/csh_prp_formal_binds.sv
formal/csh_prp_formal.sv
