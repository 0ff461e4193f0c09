# ============================================================================
# unit.mk
# PRP walker and back-end interface unit tests
# ============================================================================

# ----------------------------------------------------------------------------
# PRP walker
# ----------------------------------------------------------------------------
PRP_TESTS := prp_random prp_chain prp_errors prp_reuse prp_skip prp_reset prp_perf prp_perf_offset \
             prp_stream prp_fill_behind prp_disp_behind prp_out_stall prp_list_err_once prp_land_race \
             prp_desc_hold prp_perf_shuffle prp_drop_wait

UNIT_TESTS += $(PRP_TESTS)

$(foreach test,$(PRP_TESTS),$(eval $(test)_TOP := tb_csh_prp))
$(foreach test,$(PRP_TESTS),$(eval $(test)_FLIST := dv/unit/prp/prp.f))
$(foreach test,$(PRP_TESTS),$(eval $(test)_SEED := 11))

# ----------------------------------------------------------------------------
# Back-end interface
# ----------------------------------------------------------------------------
UNIT_TESTS += be_random be_fence
be_random_TOP   := tb_csh_be
be_random_FLIST := dv/unit/prp/be.f
be_random_SEED  := 12
be_fence_TOP    := tb_csh_be
be_fence_FLIST  := dv/unit/prp/be.f
be_fence_SEED   := 12
