// ============================================================================
// csh_cpl_waivers.vlt
// Completion engine lint waivers, each with its reason
// ============================================================================

`verilator_config

// The notification FIFO is never pushed without room, which the pick checks,
// so its input ready is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpl/csh_cpl.v" -match "*'cpl_irq_in_ready'*"

// The attribute copy keeps only the CQ base and size of the shared row bus
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpl/csh_cpl_attr.v" -match "*'qctx_rd_row'*"
