# ============================================================================
# unit.mk
# Completion engine tests
# ============================================================================

CPL_TESTS := cpl_wrap cpl_full cpl_delete cpl_c2_append_in_pipe cpl_c3_db_in_s2 \
             cpl_c4_db_in_s1 cpl_random cpl_random_wide cpl_reset cpl_dr17_size2 \
             cpl_dr17_order cpl_db_refuse cpl_db_in_post cpl_delete_sweep \
             cpl_head_laps cpl_attr_known

UNIT_TESTS += $(CPL_TESTS)

$(foreach test,$(CPL_TESTS),$(eval $(test)_TOP := tb_csh_cpl))
$(foreach test,$(CPL_TESTS),$(eval $(test)_FLIST := dv/unit/cpl/cpl.f))
$(foreach test,$(CPL_TESTS),$(eval $(test)_SEED := 31))
