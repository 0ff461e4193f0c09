# ============================================================================
# unit.mk
# Queue context unit tests
# ============================================================================

QCTX_TESTS := qctx_prims qctx_readport qctx_reset

UNIT_TESTS += $(QCTX_TESTS)

$(foreach test,$(QCTX_TESTS),$(eval $(test)_TOP := csh_qctx_tb))
$(foreach test,$(QCTX_TESTS),$(eval $(test)_FLIST := dv/unit/qctx/qctx_tb.f))
$(foreach test,$(QCTX_TESTS),$(eval $(test)_SEED := 1))

# Four queues, the size of the formal runs, with the attribute array in flops
UNIT_TESTS += qctx_prims_q4
qctx_prims_q4_TOP   := csh_qctx_tb
qctx_prims_q4_FLIST := dv/unit/qctx/qctx_tb.f
qctx_prims_q4_FLAGS := -GNQ=4
qctx_prims_q4_SEED  := 4
