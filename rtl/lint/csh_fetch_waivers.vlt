// ============================================================================
// csh_fetch_waivers.vlt
// Submission fetch lint waivers, each with its reason
// ============================================================================

`verilator_config

// The fetch unit reads only the SQ half of the shared queue row
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch_row.v" -match "*'qctx_rd_row'*"
// Beats are counted by index, so the last flag of the shared response bus is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch.v" -match "*'dma_rsp_last'*"
// Credits are counted per SQ, and the freed context number belongs to the parser
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch.v" -match "*'cpl_free_ctx'*"
// Picks are throttled by the issue FIFO's count, so its ready is only checked by the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch_row.v" -match "*'fetch_hrdq_in_ready'*"
// The one-hot outputs of the create and class lookup searches are not needed beside their index
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch.v" -match "*'fetch_create_onehot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch.v" -match "*'fetch_lookup_onehot'*"
// The pick data FIFO is as deep as the request FIFO and read only with a row, so its
// handshake outputs and count are only checked by the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch_row.v" -match "*'fetch_pickd_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch_row.v" -match "*'fetch_pickd_out_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch_row.v" -match "*'fetch_pickd_count'*"
// Staging cookies are slot numbers, narrower than the shared cookie field
lint_off -rule UNUSEDSIGNAL -file "*rtl/fetch/csh_fetch_ring.v" -match "*'dma_rsp_cookie'*"
