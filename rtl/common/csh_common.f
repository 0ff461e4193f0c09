// ============================================================================
// csh_common.f
// Shared RTL blocks and RAM wrappers
// ============================================================================
rtl/common/csh_ffs.v
rtl/common/csh_fifo.v
rtl/common/csh_skid.v
rtl/common/csh_rr_arb.v
rtl/common/csh_ram_sp.v
rtl/common/csh_ram_sp_macro.v
rtl/common/csh_ram_1r1w.v
rtl/common/csh_ram_1r1w_macro.v
