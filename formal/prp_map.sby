# ============================================================================
# prp_map.sby
# PRP walker host range proof
# ============================================================================

[tasks]
cover
chain_cover
map_bmc

[options]
cover: mode cover
cover: depth 18
chain_cover: mode cover
chain_cover: depth 32
map_bmc: mode bmc
map_bmc: depth 16
timeout 840
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
~chain_cover: read_slang -D CSH_PRP_WHOLE -I include -f prp_map.f --top csh_prp_map_formal
chain_cover: read_slang -D CSH_PRP_WHOLE -D CSH_MAP_CHAIN -I include -f prp_map.f --top csh_prp_map_formal
prep -top csh_prp_map_formal
flatten
setundef -anyseq

[files]
include rtl/include
formal/prp_map.f
formal/csh_formal_ram_sp_watch.v
rtl/common/csh_rr_arb.v
rtl/prp/csh_prp_pending.v
rtl/prp/csh_prp_lookup.v
rtl/prp/csh_prp.v
formal/csh_prp_props.sv
dv/chk/csh_prp_formal_binds.sv
formal/csh_prp_map_formal.sv
