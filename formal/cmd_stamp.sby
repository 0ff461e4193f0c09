# ============================================================================
# cmd_stamp.sby
# SQ head stamp row proof
# ============================================================================

[tasks]
induction
cover

[options]
induction: mode prove
induction: depth 4
cover: mode cover
cover: depth 12
timeout 420
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -I include -f cmd_stamp.f --top csh_cmd_stamp_formal
prep -top csh_cmd_stamp_formal
flatten
setundef -anyseq

[files]
include rtl/include
formal/cmd_stamp.f
formal/csh_formal_ram_1r1w.v
rtl/cmd/csh_cmd_stamp.v
formal/csh_cmd_stamp_props.sv
dv/chk/csh_cmd_stamp_formal_binds.sv
formal/csh_cmd_stamp_formal.sv
