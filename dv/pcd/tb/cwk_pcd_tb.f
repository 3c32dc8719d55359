// ============================================================================
// cwk_pcd_tb.f : precoder testbench sources
// ============================================================================
+incdir+dv/pcd/tb
dv/common/cwk_tb_pkg.sv
dv/pcd/tb/cwk_pcd_tb_pkg.sv
dv/pcd/tb/cwk_pcd_tb_model_pkg.sv
dv/common/cwk_tb_ram.sv
dv/common/cwk_tb_axis_src.sv
dv/pcd/tb/cwk_pcd_tb_coef_src.sv
dv/common/cwk_tb_axis_sink.sv
dv/common/cwk_tb_apb.sv
dv/pcd/tb/cwk_pcd_tb_chk.sv
dv/pcd/tb/cwk_pcd_tb_scoreboard.sv
dv/pcd/tb/cwk_pcd_tb_tests.sv
dv/pcd/tb/cwk_pcd_tb.sv
