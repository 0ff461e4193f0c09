// ============================================================================
// csh_qctx_waivers.vlt
// Lint waivers for csh_qctx, each with its reason
// ============================================================================

`verilator_config

// Every unit takes NUM_CTX so the top level can pass one parameter set, and the
// queue context has no per-context state
lint_off -rule UNUSEDPARAM -file "*rtl/qctx/csh_qctx.v" -match "*'NUM_CTX'*"

// Queue bases are 4 KiB aligned, so the row keeps only address bits 63:12
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/csh_qctx.v" -match "*'regs_qctx_base'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/csh_qctx.v" -match "*'fw_qctx_base'*"

// With 16 queues or fewer the attribute array is a 16-row flop array, which
// takes only the low QID bits of a read request
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/csh_qctx.v" -match "*'qctx_rd_qid'*"
