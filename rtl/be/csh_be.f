// ============================================================================
// csh_be.f
// Back-end interface sources
// ============================================================================
rtl/be/csh_be.v
