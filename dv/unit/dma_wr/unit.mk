# ============================================================================
# unit.mk
# Host write mover unit tests
# ============================================================================

DMA_WR_TESTS := dma_wr_aligned dma_wr_offset dma_wr_misc dma_wr_errors dma_wr_small dma_wr_perf \
                dma_wr_perf_offset dma_wr_reset dma_wr_drop dma_wr_drop_split dma_wr_drop_first \
                dma_wr_drop_error

UNIT_TESTS += $(DMA_WR_TESTS)

$(foreach test,$(DMA_WR_TESTS),$(eval $(test)_TOP := tb_csh_dma_wr))
$(foreach test,$(DMA_WR_TESTS),$(eval $(test)_FLIST := dv/unit/dma_wr/dma_wr_tb.f))

dma_wr_aligned_SEED     := 401
dma_wr_offset_SEED      := 402
dma_wr_misc_SEED        := 403
dma_wr_errors_SEED      := 404
dma_wr_small_SEED       := 405
dma_wr_perf_SEED        := 406
dma_wr_perf_offset_SEED := 407
dma_wr_reset_SEED       := 408
dma_wr_drop_SEED        := 409
dma_wr_drop_split_SEED  := 410
dma_wr_drop_first_SEED  := 411
dma_wr_drop_error_SEED  := 412
