# ============================================================================
# row22.sby : mutant row 22 against the commit unit
# ============================================================================
# The mutated reset value of busy matters only to a result that arrives
# before the first pass start after reset. The miter tasks take the commit
# unit behind an input mask that drops such a result, and the contract tasks
# prove on the whole block that none arrives. Multiplier outputs and the
# monitor's verdict are cut to free values there, which only widens the
# behaviour covered. The miter compares the commit buffer at its pins, and
# both copies read the same data from it.

[tasks]
l2t4 miter
l8 miter
default miter
contract_l2t4 contract
contract_l8 contract
contract_default contract
contract_min contract

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
l2t4: read_slang --empty-blackboxes -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_upd_commit_env rtl/cwk_vce_pkg.sv cwk_ram_1r1w_pins.sv rtl/cwk_vce_upd_commit.sv cwk_vce_upd_commit_env.sv cwk_equiv_reset.sv --top cwk_vce_upd_commit_env
l8: read_slang --empty-blackboxes -D CWK_VCE_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_vce_upd_commit_env rtl/cwk_vce_pkg.sv cwk_ram_1r1w_pins.sv rtl/cwk_vce_upd_commit.sv cwk_vce_upd_commit_env.sv cwk_equiv_reset.sv --top cwk_vce_upd_commit_env
default: read_slang --empty-blackboxes -D CWK_EQUIV_TOP=cwk_vce_upd_commit_env rtl/cwk_vce_pkg.sv cwk_ram_1r1w_pins.sv rtl/cwk_vce_upd_commit.sv cwk_vce_upd_commit_env.sv cwk_equiv_reset.sv --top cwk_vce_upd_commit_env
miter: proc
miter: flatten
miter: expose -evert t:cwk_ram*
miter: select -set kept t:$aldff
miter: script equiv_gold.ys
l2t4: read_slang --empty-blackboxes -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_upd_commit_env rtl/cwk_vce_pkg.sv cwk_ram_1r1w_pins.sv mutant.sv cwk_vce_upd_commit_env.sv cwk_equiv_reset.sv --top cwk_vce_upd_commit_env
l8: read_slang --empty-blackboxes -D CWK_VCE_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_vce_upd_commit_env rtl/cwk_vce_pkg.sv cwk_ram_1r1w_pins.sv mutant.sv cwk_vce_upd_commit_env.sv cwk_equiv_reset.sv --top cwk_vce_upd_commit_env
default: read_slang --empty-blackboxes -D CWK_EQUIV_TOP=cwk_vce_upd_commit_env rtl/cwk_vce_pkg.sv cwk_ram_1r1w_pins.sv mutant.sv cwk_vce_upd_commit_env.sv cwk_equiv_reset.sv --top cwk_vce_upd_commit_env
miter: proc
miter: flatten
miter: expose -evert t:cwk_ram*
miter: select -set kept t:$aldff
miter: script equiv_gate.ys
miter: script equiv_miter.ys
contract_l2t4: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce -f rtl/cwk_vce.f cwk_vce_commit_contract_chk.sv cwk_equiv_reset.sv --top cwk_vce
contract_l8: read_slang -D CWK_VCE_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_vce -f rtl/cwk_vce.f cwk_vce_commit_contract_chk.sv cwk_equiv_reset.sv --top cwk_vce
contract_default: read_slang -D CWK_EQUIV_TOP=cwk_vce -f rtl/cwk_vce.f cwk_vce_commit_contract_chk.sv cwk_equiv_reset.sv --top cwk_vce
contract_min: read_slang -D CWK_EQUIV_TOP=cwk_vce -f rtl/cwk_vce_min.f cwk_vce_commit_contract_chk.sv cwk_equiv_reset.sv --top cwk_vce
contract: prep -flatten -top cwk_vce
contract: cutpoint t:$mul
contract: cutpoint w:mon_upd_valid w:mon_upd_verdict
contract: memory_map
contract: opt -fast

[files]
rtl ../../../rtl
mutant.sv ../../../build/mutants/equiv/src/22/rtl/cwk_vce_upd_commit.sv
cwk_vce_upd_commit_env.sv
cwk_ram_1r1w_pins.sv
cwk_vce_commit_contract_chk.sv
cwk_equiv_reset.sv
equiv_gold.ys
equiv_gate.ys
equiv_miter.ys
