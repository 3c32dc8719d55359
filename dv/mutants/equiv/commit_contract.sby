# The commit unit's equivalence proof for its reset value of busy assumes
# that no update result arrives before the first pass start after reset.
# This proves that assumption on the whole block at 2 lines and 4 tones.
# Multiplier outputs and the monitor's verdict and valid are cut to free
# values, which only widens the behaviour the proof covers.
[options]
mode prove
timeout 540

[engines]
abc pdr

[script]
read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_commit_contract_chk.sv --top cwk_vce
prep -flatten -top cwk_vce
cutpoint t:$mul
cutpoint w:mon_upd_valid w:mon_upd_verdict
memory_map
opt -fast

[files]
rtl ../../../rtl
cwk_vce_commit_contract_chk.sv
