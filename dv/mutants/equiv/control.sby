# ============================================================================
# control.sby : the miter flow against rows that the tests kill
# ============================================================================
# Each task takes a row that its test kills and must find a difference.
# Row 16 sets the reset value of the store's host done flag, and its miter
# keeps every register with a reset whole. Rows 24 and 58 run with the kept
# registers of rows 23 and 60.

[tasks]
row16
row24
row58

[options]
mode prove
expect fail
timeout 1800

[engines]
abc pdr

[script]
row16: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_host_path rtl/cwk_vce_store_host.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_regs_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
row24: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_mon_gate rtl/cwk_vce_pkg.sv rtl/cwk_vce_mon_gate.sv cwk_equiv_reset.sv --top cwk_vce_mon_gate
row58: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_regs.sv cwk_equiv_reset.sv --top cwk_pcd_regs
proc
flatten
row16: select -set kept t:$aldff
row24: select -set kept w:valid_v1 w:restart_v1 w:qualify_v1 %u %u %ci1
row58: select -set kept w:error_q w:response_valid_q w:write_q w:sel_host_cmd_q %u %u %u %ci1
script equiv_gold.ys
row16: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_host_path mutant.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_regs_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
row24: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_mon_gate rtl/cwk_vce_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_vce_mon_gate
row58: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_regs
proc
flatten
row16: select -set kept t:$aldff
row24: select -set kept w:valid_v1 w:restart_v1 w:qualify_v1 %u %u %ci1
row58: select -set kept w:error_q w:response_valid_q w:write_q w:sel_host_cmd_q %u %u %u %ci1
script equiv_gate.ys
script equiv_miter.ys

[files]
rtl ../../../rtl
row16: mutant.sv ../../../build/mutants/equiv/src/16/rtl/cwk_vce_store_host.sv
row24: mutant.sv ../../../build/mutants/equiv/src/24/rtl/cwk_vce_mon_gate.sv
row58: mutant.sv ../../../build/mutants/equiv/src/58/rtl/cwk_pcd_regs.sv
cwk_vce_host_path.sv
cwk_equiv_reset.sv
equiv_gold.ys
equiv_gate.ys
equiv_miter.ys
