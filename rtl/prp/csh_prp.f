// ============================================================================
// csh_prp.f
// PRP walker sources
// ============================================================================
rtl/prp/csh_prp_pending.v
rtl/prp/csh_prp_lookup.v
rtl/prp/csh_prp.v
