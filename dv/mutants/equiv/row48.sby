# ============================================================================
# row48.sby : mutant row 48 against each feedforward lane, two lines
# ============================================================================
# The mutated select differs from the original only in a build of one beat,
# which is the 2-line build. Every lane is a task of its own, because the
# lane number enters the pair that the select shifts. The row changes no
# register, so every register output is cut and the miter is combinational.
# Submodules such as the multiplier are found by name in rtl/.

[tasks]
lane0
lane1
lane2
lane3

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
lane0: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_feedforward_lane -G LANE=0 -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_feedforward_lane.sv cwk_equiv_reset.sv --top cwk_pcd_feedforward_lane
lane1: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_feedforward_lane -G LANE=1 -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_feedforward_lane.sv cwk_equiv_reset.sv --top cwk_pcd_feedforward_lane
lane2: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_feedforward_lane -G LANE=2 -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_feedforward_lane.sv cwk_equiv_reset.sv --top cwk_pcd_feedforward_lane
lane3: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_feedforward_lane -G LANE=3 -y rtl rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_feedforward_lane.sv cwk_equiv_reset.sv --top cwk_pcd_feedforward_lane
proc
flatten
select -set kept c:*equiv_reset*
script equiv_gold.ys
lane0: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_feedforward_lane -G LANE=0 -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_feedforward_lane
lane1: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_feedforward_lane -G LANE=1 -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_feedforward_lane
lane2: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_feedforward_lane -G LANE=2 -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_feedforward_lane
lane3: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_pcd_feedforward_lane -G LANE=3 -y rtl rtl/cwk_pcd_pkg.sv mutant.sv cwk_equiv_reset.sv --top cwk_pcd_feedforward_lane
proc
flatten
select -set kept c:*equiv_reset*
script equiv_gate.ys
script equiv_miter.ys

[files]
rtl ../../../rtl
mutant.sv ../../../build/mutants/equiv/src/48/rtl/cwk_pcd_feedforward_lane.sv
cwk_equiv_reset.sv
equiv_gold.ys
equiv_gate.ys
equiv_miter.ys
