# ============================================================================
# cmd.sby
# Context ownership proofs
# ============================================================================

[tasks]
cover
owner_pdr   owner aig
owner_bmc   owner
owner_deep  owner

[options]
cover: mode cover
cover: depth 34
owner_pdr: mode prove
owner_bmc: mode bmc
owner_deep: mode bmc
timeout 840
vcd_sim on
owner_bmc: depth 26
owner_deep: depth 31

[engines]
cover: smtbmc bitwuzla
owner_pdr: abc pdr
owner_bmc: smtbmc bitwuzla
owner_deep: smtbmc bitwuzla

[script]
read_slang -I include -f cmd.f --top csh_cmd_formal
prep -top csh_cmd_formal
flatten
cover: chformal -assert -remove
cover: opt_clean
aig: memory_map -formal
aig: opt_clean
aig: techmap
aig: opt -fast
setundef -anyseq

[files]
include rtl/include
formal/cmd.f
rtl/common/csh_ffs.v
rtl/common/csh_fifo.v
rtl/common/csh_rr_arb.v
rtl/common/csh_ram_1r1w.v
rtl/common/csh_ram_1r1w_macro.v
rtl/macros/fakeregfile_64x64.v
rtl/cmd/csh_cmd_freelist.v
rtl/cmd/csh_cmd_parse.v
rtl/cmd/csh_cmd_update.v
rtl/cmd/csh_cmd_outbuf.v
rtl/cmd/csh_cmd_track.v
rtl/cmd/csh_cmd_stamp.v
rtl/cmd/csh_cmd.v
formal/csh_formal_ram_sp_exact.v
formal/csh_cmd_props.sv
dv/chk/csh_cmd_formal_binds.sv
formal/csh_cmd_formal.sv
