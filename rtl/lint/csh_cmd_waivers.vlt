// ============================================================================
// csh_cmd_waivers.vlt
// Lint waivers for the command unit
// ============================================================================

`verilator_config

// The cmd_chk_* wires carry internal state to the bound checker and have no
// reader in the RTL itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmd/csh_cmd.v" -match "*'cmd_chk_*'*"

// The SQID of a freed context goes to the fetch credit count, and the tracker
// frees by context number alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmd/csh_cmd.v" -match "*'cpl_free_sqid'*"

// The tracker takes the direction of a returned chunk from its context row or
// its firmware request, so the echoed direction is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmd/csh_cmd.v" -match "*'dma_ret_dir'*"
