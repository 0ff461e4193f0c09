// ============================================================================
// csh_fw_waivers.vlt
// Lint waivers for csh_fw, each with its reason
// ============================================================================

`verilator_config

// Every unit takes NUM_CTX so the top level can pass one parameter set, and the
// firmware unit has no per-context state
lint_off -rule UNUSEDPARAM -file "*rtl/fw/csh_fw.v" -match "*'NUM_CTX'*"

// The APB map gives firmware no window on the MSI-X table or PBA, so the read
// channel is tied off and its answers are never expected
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw/csh_fw.v" -match "*'fw_msixrd_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw/csh_fw.v" -match "*'irq_msixrd_*'*"

// No APB register shows the queue valid bits or the stop level. The disable
// reaches the unit as a controller event instead.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw/csh_fw.v" -match "*'qctx_sq_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw/csh_fw.v" -match "*'qctx_cq_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw/csh_fw.v" -match "*'regs_ctrl_stop'*"

// APB accesses are 32 bits wide and address bits 1:0 are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw/csh_fw_apb.v" -match "*'apb_paddr'*"
