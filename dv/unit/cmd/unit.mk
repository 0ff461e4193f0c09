# ============================================================================
# unit.mk
# Unit tests of the command parser, contexts and tracker
# ============================================================================

CMD_TB_F := dv/unit/cmd/cmd.f

# ----------------------------------------------------------------------------
# Full size
# ----------------------------------------------------------------------------
UNIT_TESTS += cmd_parse
cmd_parse_TOP   := tb_csh_cmd
cmd_parse_FLIST := $(CMD_TB_F)
cmd_parse_SEED  := 201

UNIT_TESTS += cmd_traffic
cmd_traffic_TOP   := tb_csh_cmd
cmd_traffic_FLIST := $(CMD_TB_F)
cmd_traffic_SEED  := 202

UNIT_TESTS += cmd_firmware
cmd_firmware_TOP   := tb_csh_cmd
cmd_firmware_FLIST := $(CMD_TB_F)
cmd_firmware_SEED  := 203

UNIT_TESTS += cmd_abort
cmd_abort_TOP   := tb_csh_cmd
cmd_abort_FLIST := $(CMD_TB_F)
cmd_abort_SEED  := 204

# ----------------------------------------------------------------------------
# Eight contexts, so contexts are reused constantly
# ----------------------------------------------------------------------------
UNIT_TESTS += cmd_small
cmd_small_TOP   := tb_csh_cmd
cmd_small_FLIST := $(CMD_TB_F)
cmd_small_FLAGS := -GNUM_CTX=8 -GNUM_QUEUES=4
cmd_small_SEED  := 205

# ----------------------------------------------------------------------------
# Throughput with a fast environment
# ----------------------------------------------------------------------------
UNIT_TESTS += cmd_rate_4k
cmd_rate_4k_TOP   := tb_csh_cmd
cmd_rate_4k_FLIST := $(CMD_TB_F)
cmd_rate_4k_SEED  := 206

UNIT_TESTS += cmd_rate_128k
cmd_rate_128k_TOP   := tb_csh_cmd
cmd_rate_128k_FLIST := $(CMD_TB_F)
cmd_rate_128k_SEED  := 207

# ----------------------------------------------------------------------------
# Reset in mid-traffic
# ----------------------------------------------------------------------------
UNIT_TESTS += cmd_reset
cmd_reset_TOP   := tb_csh_cmd
cmd_reset_FLIST := $(CMD_TB_F)
cmd_reset_SEED  := 208

# ----------------------------------------------------------------------------
# SQ head stamps with few SQs and slow completion acceptance
# ----------------------------------------------------------------------------
UNIT_TESTS += cmd_stamp
cmd_stamp_TOP   := tb_csh_cmd
cmd_stamp_FLIST := $(CMD_TB_F)
cmd_stamp_SEED  := 209

# ----------------------------------------------------------------------------
# Firmware-bound entries waiting for a full mailbox while hardware commands
# complete, with cmd_hw_idle held low until each mailbox handshake
# ----------------------------------------------------------------------------
UNIT_TESTS += cmd_mbox_hold
cmd_mbox_hold_TOP   := tb_csh_cmd
cmd_mbox_hold_FLIST := $(CMD_TB_F)
cmd_mbox_hold_SEED  := 210

# ----------------------------------------------------------------------------
# Two and four abort slots on one command
# ----------------------------------------------------------------------------
UNIT_TESTS += cmd_abort_groups
cmd_abort_groups_TOP   := tb_csh_cmd
cmd_abort_groups_FLIST := $(CMD_TB_F)
cmd_abort_groups_SEED  := 211
