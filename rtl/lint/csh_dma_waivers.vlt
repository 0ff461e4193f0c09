// ============================================================================
// csh_dma_waivers.vlt
// Host DMA engine shell lint waivers, each with its reason
// ============================================================================

`verilator_config

// Every unit takes both size parameters so that the top level connects them
// uniformly; the DMA engine has no per-queue or per-context array
lint_off -rule UNUSEDPARAM -file "*rtl/dma/csh_dma.v" -match "*'NUM_QUEUES'*"
lint_off -rule UNUSEDPARAM -file "*rtl/dma/csh_dma.v" -match "*'NUM_CTX'*"
