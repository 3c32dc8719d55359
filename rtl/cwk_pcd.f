// ============================================================================
// cwk_pcd.f : precoder build
// ============================================================================
rtl/cwk_pcd_pkg.sv
rtl/cwk_pcd_cmul.sv
rtl/cwk_fifo_sync.sv
rtl/cwk_ram_1r1w.sv
rtl/cwk_reset_sync.sv
rtl/cwk_round_sat.sv
rtl/cwk_pcd_ingress.sv
rtl/cwk_pcd_feedback_mac.sv
rtl/cwk_pcd_feedback_row.sv
rtl/cwk_pcd_feedback.sv
rtl/cwk_pcd_feedforward_lane.sv
rtl/cwk_pcd_feedforward.sv
rtl/cwk_pcd_egress.sv
rtl/cwk_pcd_coef_store_intake.sv
rtl/cwk_pcd_coef_store_commit.sv
rtl/cwk_pcd_coef_store_flight.sv
rtl/cwk_pcd_coef_store.sv
rtl/cwk_pcd_regs_counters.sv
rtl/cwk_pcd_regs_host.sv
rtl/cwk_pcd_regs.sv
rtl/cwk_pcd.sv
