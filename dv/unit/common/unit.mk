# ============================================================================
# unit.mk
# Unit tests of the common blocks
# ============================================================================

COMMON_TB_F := dv/unit/common/common.f

# Name, testbench top, parameters, seed
define common_test
UNIT_TESTS += $(1)
$(1)_TOP   := $(2)
$(1)_FLIST := $(COMMON_TB_F)
$(1)_FLAGS := $(3)
$(1)_SEED  := $(4)
endef

# ----------------------------------------------------------------------------
# FIFO, skid buffer and arbiter
# ----------------------------------------------------------------------------
$(eval $(call common_test,common_fifo_d2,  tb_csh_fifo,  -GDEPTH=2,           101))
$(eval $(call common_test,common_fifo_d3,  tb_csh_fifo,  -GDEPTH=3,           102))
$(eval $(call common_test,common_fifo_d8,  tb_csh_fifo,  -GDEPTH=8 -GWIDTH=37,103))
$(eval $(call common_test,common_skid,     tb_csh_skid,  ,                    104))
$(eval $(call common_test,common_rr_arb_5, tb_csh_rr_arb,-GNUM=5,             105))
$(eval $(call common_test,common_rr_arb_64,tb_csh_rr_arb,-GNUM=64,            106))

# ----------------------------------------------------------------------------
# RAM wrappers (shape codes from csh_ram_shapes.vh)
# ----------------------------------------------------------------------------
$(eval $(call common_test,common_ram_sp_flop_48x40,  tb_csh_ram_sp,  -GDEPTH=48 -GWIDTH=40 -GSHAPE=0,  107))
$(eval $(call common_test,common_ram_sp_256x600,     tb_csh_ram_sp,  -GDEPTH=256 -GWIDTH=600 -GSHAPE=1,108))
$(eval $(call common_test,common_ram_sp_600x70,      tb_csh_ram_sp,  -GDEPTH=600 -GWIDTH=70 -GSHAPE=5, 109))
$(eval $(call common_test,common_ram_sp_33x96,       tb_csh_ram_sp,  -GDEPTH=33 -GWIDTH=96 -GSHAPE=2,  110))
$(eval $(call common_test,common_ram_1r1w_flop_20x50,tb_csh_ram_1r1w,-GDEPTH=20 -GWIDTH=50 -GSHAPE=0,  111))
$(eval $(call common_test,common_ram_1r1w_32x224,    tb_csh_ram_1r1w,-GDEPTH=32 -GWIDTH=224 -GSHAPE=18,112))
$(eval $(call common_test,common_ram_1r1w_200x64,    tb_csh_ram_1r1w,-GDEPTH=200 -GWIDTH=64 -GSHAPE=17,113))

# Fewer words than one macro, so the short-address branch is built
$(eval $(call common_test,common_ram_1r1w_12x46,tb_csh_ram_1r1w,-GDEPTH=12 -GWIDTH=46 -GSHAPE=18,114))
