// ============================================================================
// csh_be_waivers.vlt
// Back-end interface lint waivers, each with its reason
// ============================================================================

`verilator_config

// The port list is common to every unit, and the queues hold no per-queue or
// per-context state
lint_off -rule UNUSEDPARAM -file "*rtl/be/csh_be.v" -match "*'NUM_QUEUES'*"
lint_off -rule UNUSEDPARAM -file "*rtl/be/csh_be.v" -match "*'NUM_CTX'*"

// Pushes are gated by the registered count, which implies the FIFO's own ready
lint_off -rule UNUSEDSIGNAL -file "*rtl/be/csh_be.v" -match "*'be_abort_in_ready'*"
