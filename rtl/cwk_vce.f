// ============================================================================
// cwk_vce.f : default build of the block
// ============================================================================
rtl/cwk_vce_pkg.sv
rtl/cwk_cmul.sv
rtl/cwk_fifo_sync.sv
rtl/cwk_ram_1r1w.sv
rtl/cwk_reset_sync.sv
rtl/cwk_round_sat.sv
rtl/cwk_vce_canc_lane.sv
rtl/cwk_vce_canc_out.sv
rtl/cwk_vce_canc_seq.sv
rtl/cwk_vce_canceller.sv
rtl/cwk_vce_coef_store.sv
rtl/cwk_vce_ef_pilot.sv
rtl/cwk_vce_egress.sv
rtl/cwk_vce_error_former.sv
rtl/cwk_vce_feq.sv
rtl/cwk_vce_ingress.sv
rtl/cwk_vce_line_ctrl.sv
rtl/cwk_vce_mon_collapse.sv
rtl/cwk_vce_mon_gate.sv
rtl/cwk_vce_monitor.sv
rtl/cwk_vce_regs_cfg.sv
rtl/cwk_vce_regs_host.sv
rtl/cwk_vce_regs.sv
rtl/cwk_vce_regs_counters.sv
rtl/cwk_vce_store_flight.sv
rtl/cwk_vce_store_host.sv
rtl/cwk_vce_upd_commit.sv
rtl/cwk_vce_upd_feq.sv
rtl/cwk_vce_upd_word_pos.sv
rtl/cwk_vce_upd_fold.sv
rtl/cwk_vce_upd_lms.sv
rtl/cwk_vce_upd_seq.sv
rtl/cwk_vce_upd_step.sv
rtl/cwk_vce_upd_join.sv
rtl/cwk_vce_updater.sv
rtl/cwk_vce.sv
