// ============================================================================
// csh_regs_waivers.vlt
// Lint waivers for csh_regs, each with its reason
// ============================================================================

`verilator_config

// Every unit takes NUM_CTX so the top level can pass one parameter set, and the
// register file has no per-context state
lint_off -rule UNUSEDPARAM -file "*rtl/regs/csh_regs.v" -match "*'NUM_CTX'*"

// The doorbell checks need only the two queue sizes of the shared row bus
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/csh_regs_db.v" -match "*'qctx_rd_row'*"
