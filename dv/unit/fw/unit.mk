# ============================================================================
# unit.mk
# Firmware unit tests
# ============================================================================

FW_TESTS := fw_regs fw_mbox fw_qop fw_xfer fw_abort fw_abort_groups fw_fence fw_events fw_reset \
            fw_shn_ack_normal fw_shn_ack_other fw_shn_ack_cc_window

UNIT_TESTS += $(FW_TESTS)

$(foreach test,$(FW_TESTS),$(eval $(test)_TOP := csh_fw_tb))
$(foreach test,$(FW_TESTS),$(eval $(test)_FLIST := dv/unit/fw/fw_tb.f))
$(foreach test,$(FW_TESTS),$(eval $(test)_SEED := 7))
