# ============================================================================
# row48.eqy : mutant row 48 against one feedforward lane, two lines
# ============================================================================
# The mutated select differs from the original only in a build of one beat.
# There the pair is two bits wide, so the shifted pair is zero, the value
# that the original select gives. The lane number does not enter the select.

[gold]
read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 --top cwk_pcd_feedforward_lane rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_cmul.sv rtl/cwk_pcd_feedforward_lane.sv
prep -top cwk_pcd_feedforward_lane
flatten

[gate]
!python3 scripts/mutant_apply.py 48 build/mequiv/eqy48_src
read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 --top cwk_pcd_feedforward_lane rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_cmul.sv build/mequiv/eqy48_src/rtl/cwk_pcd_feedforward_lane.sv
prep -top cwk_pcd_feedforward_lane
flatten

[strategy sat]
use sat
depth 1
