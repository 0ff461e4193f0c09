// ============================================================================
// csh_dma_wr_waivers.vlt
// Lint waivers for csh_dma_wr, each with its reason
// ============================================================================

`verilator_config

// Every host write uses one ID, so write responses are matched by order and
// BID carries no information
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_wr.v" -match "*'m_axi_host_bid'*"

// The buffer read splitter needs neither a tag nor the last-burst flag, because
// read bursts are tracked by address alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_wr.v" -match "*'ar_cand_last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_wr.v" -match "*'ar_cand_tag'*"

// Each end-of-segment sum is a full add of the start offset and the length,
// and only its beat field is used
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_wr_seg.v" -match "*'seg_buf_last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_wr_seg.v" -match "*'seg_host_block_last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_wr_seg.v" -match "*'seg_buf_block_last'*"

// The host burst gate finds the buffer burst of a host burst from its chunk
// offset, so the host splitter's first-burst flag is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_wr.v" -match "*'aw_cand_first'*"

// The chunk offset of a host burst is a full subtract, and only its block
// field is used
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_wr_gate.v" -match "*'cand_ofs'*"
