# ============================================================================
# unit.mk
# Register file unit tests, run with the queue context
# ============================================================================

REGS_TESTS := regs_enable regs_doorbell regs_throughput regs_disable regs_shutdown \
              regs_msix regs_fatal regs_reset regs_tail_port regs_tail_clear regs_cq_verdict \
              regs_shn_ack_dropped regs_shn_ack_same_cycle regs_shn_mbox_no_ack \
              regs_shn_ack_kept regs_shn_abrupt_mbox regs_shn_ack_cc_window regs_shn_ack_cc_other

UNIT_TESTS += $(REGS_TESTS)

$(foreach test,$(REGS_TESTS),$(eval $(test)_TOP := csh_regs_tb))
$(foreach test,$(REGS_TESTS),$(eval $(test)_FLIST := dv/unit/regs/regs_tb.f))
$(foreach test,$(REGS_TESTS),$(eval $(test)_SEED := 1))
