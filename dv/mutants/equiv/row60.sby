# ============================================================================
# row60.sby : mutant row 60 against the precoder's register unit
# ============================================================================
# The error flag of the response is read only with the response valid, which
# leaves reset low and is loaded with the flag. The response registers are
# kept whole, and every other register output is cut.

[tasks]
l2t4
l8
t64
default

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
l2t4: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_regs.sv cwk_equiv_reset.sv --top cwk_pcd_regs
l8: read_slang -D CWK_PCD_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_regs.sv cwk_equiv_reset.sv --top cwk_pcd_regs
t64: read_slang -D CWK_PCD_MAX_TONES=64 -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_regs.sv cwk_equiv_reset.sv --top cwk_pcd_regs
default: read_slang -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_regs.sv cwk_equiv_reset.sv --top cwk_pcd_regs
proc
flatten
select -set kept w:error_q w:response_valid_q w:write_q w:sel_host_cmd_q %u %u %u %ci1
script equiv_gold.ys
l2t4: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_regs
l8: read_slang -D CWK_PCD_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_regs
t64: read_slang -D CWK_PCD_MAX_TONES=64 -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_regs
default: read_slang -D CWK_EQUIV_TOP=cwk_pcd_regs -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_regs
proc
flatten
select -set kept w:error_q w:response_valid_q w:write_q w:sel_host_cmd_q %u %u %u %ci1
script equiv_gate.ys
script equiv_miter.ys

[files]
rtl ../../../rtl
mutant.sv ../../../build/mutants/equiv/src/60/rtl/cwk_pcd_regs.sv
cwk_equiv_reset.sv
equiv_gold.ys
equiv_gate.ys
equiv_miter.ys
