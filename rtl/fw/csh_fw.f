// ============================================================================
// csh_fw.f
// Firmware unit sources
// ============================================================================
rtl/fw/csh_fw_apb.v
rtl/fw/csh_fw_cfg.v
rtl/fw/csh_fw_evt.v
rtl/fw/csh_fw_qop.v
rtl/fw/csh_fw_mbox.v
rtl/fw/csh_fw_xfer.v
rtl/fw/csh_fw_abort.v
rtl/fw/csh_fw.v
