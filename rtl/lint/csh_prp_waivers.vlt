// ============================================================================
// csh_prp_waivers.vlt
// PRP walker lint waivers, each with its reason
// ============================================================================

`verilator_config

// The port list is common to every unit, and the walker keeps no per-queue state
lint_off -rule UNUSEDPARAM -file "*rtl/prp/csh_prp.v" -match "*'NUM_QUEUES'*"

// Cookies carry only the pending entry index, so the upper bits are always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp.v" -match "*'dma_rsp_cookie'*"

// Each chunk brings the command length with it, so the dispatch copy is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp.v" -match "*'cmd_disp_len'*"

// Pending entry states and contexts are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp.v" -match "*'prp_pend_state_flat'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp.v" -match "*'prp_pend_ctx_flat'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp.v" -match "*'prp_pend_owner_flat'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp.v" -match "*'prp_pipe_valid'*"

// Only the stages that send chunks back name their entries to the pending table
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp.v" -match "*'prp_pipe_index'*"

// Only the page count above the 4 KiB offset bits is used
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp_lookup.v" -match "*'prp_npages_sum'*"

// Second list page positions are the sum modulo 512
lint_off -rule UNUSEDSIGNAL -file "*rtl/prp/csh_prp_lookup.v" -match "*'prp_pos_c_s3'*"
