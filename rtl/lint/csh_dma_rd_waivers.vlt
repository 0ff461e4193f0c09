// ============================================================================
// csh_dma_rd_waivers.vlt
// Lint waivers of the read mover, each with its reason
// ============================================================================

`verilator_config

// FIFO input ready, the request FIFO level and the data tag count are read only
// by the bound checker, because the credit logic guarantees room before a push
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_rd_land.v" -match "*'dma_rd_*_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_rd_chunk.v" -match "*'dma_rd_req_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_rd.v" -match "*'dma_rd_tag_data_count'*"

// Chunk buffer addresses are 4 KiB aligned, so only the page number is kept
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_rd_chunk.v" -match "*'dma_rd_chunk_buf_addr'*"

// Only the beat field of the host end offset is used, and its top bit is
// always zero for reads of at most 512 bytes
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_rd_chunk.v" -match "*'dma_rd_req_host_end'*"

// Fetch and PRP reads are at most 16 beats, so bit 4 of beats - 1 is zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_rd_tag.v" -match "*'dma_rd_fetch_len'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/csh_dma_rd_tag.v" -match "*'dma_rd_prp_len'*"
