// ============================================================================
// cwk_vce_tb.f : testbench sources
// ============================================================================
+incdir+dv/tb
dv/common/cwk_tb_pkg.sv
dv/tb/cwk_vce_tb_pkg.sv
dv/tb/cwk_vce_tb_model_pkg.sv
dv/tb/cwk_vce_tb_regs_pkg.sv
dv/common/cwk_tb_ram.sv
dv/tb/cwk_vce_tb_ram.sv
dv/common/cwk_tb_axis_src.sv
dv/common/cwk_tb_axis_sink.sv
dv/common/cwk_tb_apb.sv
dv/tb/cwk_vce_tb_scoreboard.sv
dv/tb/cwk_vce_tb_tests.sv
dv/tb/cwk_vce_tb.sv
