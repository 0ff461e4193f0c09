// ============================================================================
// csh_irq_waivers.vlt
// Interrupt unit lint waivers, each with its reason
// ============================================================================

`verilator_config

// The port list is common to every unit, and the interrupt unit keeps no
// per-context state
lint_off -rule UNUSEDPARAM -file "*rtl/irq/csh_irq.v" -match "*'NUM_CTX'*"

// Firmware has no access to the MSI-X table, so the read window is never served
lint_off -rule UNUSEDSIGNAL -file "*rtl/irq/csh_irq.v" -match "*'fw_msixrd_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/irq/csh_irq.v" -match "*'fw_msixrd_addr'*"

// Credits keep both FIFOs from filling, so their input ready and occupancy are
// read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/irq/csh_irq_agg.v" -match "*'irq_token_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/irq/csh_irq_agg.v" -match "*'irq_pend_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/irq/csh_irq_agg.v" -match "*'irq_pend_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/irq/csh_irq_agg.v" -match "*'irq_pend_count'*"

// The due scan needs only the index
lint_off -rule UNUSEDSIGNAL -file "*rtl/irq/csh_irq_agg.v" -match "*'irq_due_onehot'*"
