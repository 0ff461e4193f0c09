# ============================================================================
# unit.mk
# Interrupt unit tests
# ============================================================================

IRQ_TESTS := irq_table irq_mask irq_agg irq_timer irq_timed_gap irq_sweep irq_reset irq_random

UNIT_TESTS += $(IRQ_TESTS)

$(foreach test,$(IRQ_TESTS),$(eval $(test)_TOP := tb_csh_irq))
$(foreach test,$(IRQ_TESTS),$(eval $(test)_FLIST := dv/unit/irq/irq.f))
$(foreach test,$(IRQ_TESTS),$(eval $(test)_SEED := 21))
