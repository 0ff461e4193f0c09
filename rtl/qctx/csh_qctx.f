// ============================================================================
// csh_qctx.f
// Queue context
// ============================================================================
rtl/qctx/csh_qctx.v
