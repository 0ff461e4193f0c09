// ============================================================================
// csh_cpl.f
// Completion engine sources
// ============================================================================
rtl/cpl/csh_cpl_attr.v
rtl/cpl/csh_cpl.v
