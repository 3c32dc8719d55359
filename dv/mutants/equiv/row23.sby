# ============================================================================
# row23.sby : mutant row 23 against the impulse gate
# ============================================================================
# Both copies leave reset with no update pending, so the mutated reset value
# of valid_v1 writes back the reset state of each line's average. The stage
# 1 registers are kept whole, and every other register output is cut.

[tasks]
l2t4
l8
default

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
l2t4: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_mon_gate rtl/cwk_vce_pkg.sv rtl/cwk_vce_mon_gate.sv cwk_equiv_reset.sv --top cwk_vce_mon_gate
l8: read_slang -D CWK_VCE_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_vce_mon_gate rtl/cwk_vce_pkg.sv rtl/cwk_vce_mon_gate.sv cwk_equiv_reset.sv --top cwk_vce_mon_gate
default: read_slang -D CWK_EQUIV_TOP=cwk_vce_mon_gate rtl/cwk_vce_pkg.sv rtl/cwk_vce_mon_gate.sv cwk_equiv_reset.sv --top cwk_vce_mon_gate
proc
flatten
select -set kept w:valid_v1 w:restart_v1 w:qualify_v1 %u %u %ci1
script equiv_gold.ys
l2t4: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_mon_gate rtl/cwk_vce_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_vce_mon_gate
l8: read_slang -D CWK_VCE_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_vce_mon_gate rtl/cwk_vce_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_vce_mon_gate
default: read_slang -D CWK_EQUIV_TOP=cwk_vce_mon_gate rtl/cwk_vce_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_vce_mon_gate
proc
flatten
select -set kept w:valid_v1 w:restart_v1 w:qualify_v1 %u %u %ci1
script equiv_gate.ys
script equiv_miter.ys

[files]
rtl ../../../rtl
mutant.sv ../../../build/mutants/equiv/src/23/rtl/cwk_vce_mon_gate.sv
cwk_equiv_reset.sv
equiv_gold.ys
equiv_gate.ys
equiv_miter.ys
