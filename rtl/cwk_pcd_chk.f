// ============================================================================
// cwk_pcd_chk.f : precoder bound checkers, for simulation only
// ============================================================================
rtl/chk/cwk_fifo_sync_chk.sv
rtl/chk/cwk_pcd_ingress_chk.sv
rtl/chk/cwk_pcd_feedback_chk.sv
rtl/chk/cwk_pcd_feedforward_chk.sv
rtl/chk/cwk_pcd_egress_chk.sv
rtl/chk/cwk_pcd_coef_store_chk.sv
rtl/chk/cwk_pcd_regs_chk.sv
