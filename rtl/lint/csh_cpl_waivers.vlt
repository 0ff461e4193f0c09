// ============================================================================
// csh_cpl_waivers.vlt
// Completion engine lint waivers, each with its reason
// ============================================================================

`verilator_config

// The output queue and the notification FIFO are never pushed without room,
// which post admission reserves, so their input readies are read only by the
// bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpl/csh_cpl.v" -match "*'cpl_irq_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpl/csh_cpl.v" -match "*'cpl_out_in_ready'*"

// The set-up reads keep only the CQ base and size and the SQ size and CQ ID of
// the shared row bus
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpl/csh_cpl_attr.v" -match "*'qctx_rd_row'*"

// The record's own slot and sequence number are read by the bound checker,
// which asserts that every SQHD lies past the record's own slot
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpl/csh_cpl.v" -match "*'cmd_cpl_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpl/csh_cpl.v" -match "*'cmd_cpl_seq'*"
