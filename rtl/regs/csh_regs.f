// ============================================================================
// csh_regs.f
// Register file and doorbells
// ============================================================================
rtl/regs/csh_regs_bar.v
rtl/regs/csh_regs_cfg.v
rtl/regs/csh_regs_ctrl.v
rtl/regs/csh_regs_db.v
rtl/regs/csh_regs.v
