# ============================================================================
# unit.mk
# Unit tests of the host read mover
# ============================================================================

DMA_RD_TB_F := dv/unit/dma_rd/dma_rd.f

# ----------------------------------------------------------------------------
# Mixed traffic with errors and backpressure
# ----------------------------------------------------------------------------
UNIT_TESTS += dma_rd_random
dma_rd_random_TOP   := tb_csh_dma_rd
dma_rd_random_FLIST := $(DMA_RD_TB_F)
dma_rd_random_SEED  := 201

UNIT_TESTS += dma_rd_random_b
dma_rd_random_b_TOP   := tb_csh_dma_rd
dma_rd_random_b_FLIST := $(DMA_RD_TB_F)
dma_rd_random_b_SEED  := 202

UNIT_TESTS += dma_rd_inorder
dma_rd_inorder_TOP   := tb_csh_dma_rd
dma_rd_inorder_FLIST := $(DMA_RD_TB_F)
dma_rd_inorder_SEED  := 203

UNIT_TESTS += dma_rd_reset
dma_rd_reset_TOP   := tb_csh_dma_rd
dma_rd_reset_FLIST := $(DMA_RD_TB_F)
dma_rd_reset_SEED  := 204

UNIT_TESTS += dma_rd_reset_quiet
dma_rd_reset_quiet_TOP   := tb_csh_dma_rd
dma_rd_reset_quiet_FLIST := $(DMA_RD_TB_F)
dma_rd_reset_quiet_SEED  := 209

UNIT_TESTS += dma_rd_tag_limit
dma_rd_tag_limit_TOP   := tb_csh_dma_rd
dma_rd_tag_limit_FLIST := $(DMA_RD_TB_F)
dma_rd_tag_limit_SEED  := 205

# ----------------------------------------------------------------------------
# Sequential 128 KiB write at a 320-cycle host read latency
# ----------------------------------------------------------------------------
UNIT_TESTS += dma_rd_perf_aligned
dma_rd_perf_aligned_TOP   := tb_csh_dma_rd
dma_rd_perf_aligned_FLIST := $(DMA_RD_TB_F)
dma_rd_perf_aligned_SEED  := 206

UNIT_TESTS += dma_rd_perf_offset
dma_rd_perf_offset_TOP   := tb_csh_dma_rd
dma_rd_perf_offset_FLIST := $(DMA_RD_TB_F)
dma_rd_perf_offset_SEED  := 207

UNIT_TESTS += dma_rd_drop
dma_rd_drop_TOP   := tb_csh_dma_rd
dma_rd_drop_FLIST := $(DMA_RD_TB_F)
dma_rd_drop_SEED  := 208

# ----------------------------------------------------------------------------
# Firmware requests ending inside a dword
# ----------------------------------------------------------------------------
UNIT_TESTS += dma_rd_fw_bytes
dma_rd_fw_bytes_TOP   := tb_csh_dma_rd
dma_rd_fw_bytes_FLIST := $(DMA_RD_TB_F)
dma_rd_fw_bytes_SEED  := 210

UNIT_TESTS += dma_rd_fw_random
dma_rd_fw_random_TOP   := tb_csh_dma_rd
dma_rd_fw_random_FLIST := $(DMA_RD_TB_F)
dma_rd_fw_random_SEED  := 211
