// ============================================================================
// files.f : register unit and line controller testbench sources
// ============================================================================
rtl/cwk_vce_pkg.sv
rtl/cwk_vce_regs_counters.sv
rtl/cwk_vce_regs_host.sv
rtl/cwk_vce_regs_cfg.sv
rtl/cwk_vce_regs.sv
rtl/cwk_vce_line_ctrl.sv
rtl/chk/cwk_vce_regs_chk.sv
rtl/chk/cwk_vce_line_ctrl_chk.sv
dv/unit/ctrl/tb_cwk_vce_ctrl.sv
