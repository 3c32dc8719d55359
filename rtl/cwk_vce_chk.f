// ============================================================================
// cwk_vce_chk.f : bound checkers, for simulation only
// ============================================================================
rtl/chk/cwk_fifo_sync_chk.sv
rtl/chk/cwk_vce_canc_lane_chk.sv
rtl/chk/cwk_vce_canceller_chk.sv
rtl/chk/cwk_vce_coef_store_chk.sv
rtl/chk/cwk_vce_egress_chk.sv
rtl/chk/cwk_vce_error_former_chk.sv
rtl/chk/cwk_vce_feq_chk.sv
rtl/chk/cwk_vce_ingress_chk.sv
rtl/chk/cwk_vce_line_ctrl_chk.sv
rtl/chk/cwk_vce_monitor_chk.sv
rtl/chk/cwk_vce_regs_chk.sv
rtl/chk/cwk_vce_updater_chk.sv
formal/top/cwk_vce_formal_sva.sv
