// ============================================================================
// csh_waivers.vlt
// Lint waivers, each with its reason
// ============================================================================

`verilator_config

// Include files hold shared constants named CSH_*, and each module uses only a
// few of them. Verilator does not apply a -file pattern to included text, so the
// waiver matches on the constant name instead.
lint_off -rule UNUSEDPARAM -file "*" -match "*'CSH_*"

// Macro columns are whole macros, so the padding bits above WIDTH are read out
// of the last column and dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/csh_ram_sp.v" -match "*'ram_rdata_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/csh_ram_1r1w.v" -match "*'ram_rdata_pad'*"

