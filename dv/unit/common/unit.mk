# ============================================================================
# unit.mk
# Unit tests of the common blocks
# ============================================================================

COMMON_TB_F := dv/unit/common/common.f

# ----------------------------------------------------------------------------
# FIFO, skid buffer and arbiter
# ----------------------------------------------------------------------------
UNIT_TESTS += common_fifo_d2
common_fifo_d2_TOP   := tb_csh_fifo
common_fifo_d2_FLIST := $(COMMON_TB_F)
common_fifo_d2_FLAGS := -GDEPTH=2
common_fifo_d2_SEED  := 101

UNIT_TESTS += common_fifo_d3
common_fifo_d3_TOP   := tb_csh_fifo
common_fifo_d3_FLIST := $(COMMON_TB_F)
common_fifo_d3_FLAGS := -GDEPTH=3
common_fifo_d3_SEED  := 102

UNIT_TESTS += common_fifo_d8
common_fifo_d8_TOP   := tb_csh_fifo
common_fifo_d8_FLIST := $(COMMON_TB_F)
common_fifo_d8_FLAGS := -GDEPTH=8 -GWIDTH=37
common_fifo_d8_SEED  := 103

UNIT_TESTS += common_skid
common_skid_TOP   := tb_csh_skid
common_skid_FLIST := $(COMMON_TB_F)
common_skid_SEED  := 104

UNIT_TESTS += common_rr_arb_5
common_rr_arb_5_TOP   := tb_csh_rr_arb
common_rr_arb_5_FLIST := $(COMMON_TB_F)
common_rr_arb_5_FLAGS := -GNUM=5
common_rr_arb_5_SEED  := 105

UNIT_TESTS += common_rr_arb_64
common_rr_arb_64_TOP   := tb_csh_rr_arb
common_rr_arb_64_FLIST := $(COMMON_TB_F)
common_rr_arb_64_FLAGS := -GNUM=64
common_rr_arb_64_SEED  := 106

# ----------------------------------------------------------------------------
# RAM wrappers (shape codes from csh_ram_shapes.vh)
# ----------------------------------------------------------------------------
UNIT_TESTS += common_ram_sp_flop_48x40
common_ram_sp_flop_48x40_TOP   := tb_csh_ram_sp
common_ram_sp_flop_48x40_FLIST := $(COMMON_TB_F)
common_ram_sp_flop_48x40_FLAGS := -GDEPTH=48 -GWIDTH=40 -GSHAPE=0
common_ram_sp_flop_48x40_SEED  := 107

UNIT_TESTS += common_ram_sp_256x600
common_ram_sp_256x600_TOP   := tb_csh_ram_sp
common_ram_sp_256x600_FLIST := $(COMMON_TB_F)
common_ram_sp_256x600_FLAGS := -GDEPTH=256 -GWIDTH=600 -GSHAPE=1
common_ram_sp_256x600_SEED  := 108

UNIT_TESTS += common_ram_sp_600x70
common_ram_sp_600x70_TOP   := tb_csh_ram_sp
common_ram_sp_600x70_FLIST := $(COMMON_TB_F)
common_ram_sp_600x70_FLAGS := -GDEPTH=600 -GWIDTH=70 -GSHAPE=5
common_ram_sp_600x70_SEED  := 109

UNIT_TESTS += common_ram_sp_33x96
common_ram_sp_33x96_TOP   := tb_csh_ram_sp
common_ram_sp_33x96_FLIST := $(COMMON_TB_F)
common_ram_sp_33x96_FLAGS := -GDEPTH=33 -GWIDTH=96 -GSHAPE=2
common_ram_sp_33x96_SEED  := 110

UNIT_TESTS += common_ram_1r1w_flop_20x50
common_ram_1r1w_flop_20x50_TOP   := tb_csh_ram_1r1w
common_ram_1r1w_flop_20x50_FLIST := $(COMMON_TB_F)
common_ram_1r1w_flop_20x50_FLAGS := -GDEPTH=20 -GWIDTH=50 -GSHAPE=0
common_ram_1r1w_flop_20x50_SEED  := 111

UNIT_TESTS += common_ram_1r1w_32x224
common_ram_1r1w_32x224_TOP   := tb_csh_ram_1r1w
common_ram_1r1w_32x224_FLIST := $(COMMON_TB_F)
common_ram_1r1w_32x224_FLAGS := -GDEPTH=32 -GWIDTH=224 -GSHAPE=18
common_ram_1r1w_32x224_SEED  := 112

UNIT_TESTS += common_ram_1r1w_200x64
common_ram_1r1w_200x64_TOP   := tb_csh_ram_1r1w
common_ram_1r1w_200x64_FLIST := $(COMMON_TB_F)
common_ram_1r1w_200x64_FLAGS := -GDEPTH=200 -GWIDTH=64 -GSHAPE=17
common_ram_1r1w_200x64_SEED  := 113

# Fewer words than one macro, so the short-address branch is built
UNIT_TESTS += common_ram_1r1w_12x46
common_ram_1r1w_12x46_TOP   := tb_csh_ram_1r1w
common_ram_1r1w_12x46_FLIST := $(COMMON_TB_F)
common_ram_1r1w_12x46_FLAGS := -GDEPTH=12 -GWIDTH=46 -GSHAPE=18
common_ram_1r1w_12x46_SEED  := 114
