// ============================================================================
// csh_irq.f
// Interrupt unit sources
// ============================================================================
rtl/irq/csh_irq_agg.v
rtl/irq/csh_irq.v
