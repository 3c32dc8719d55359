# Whole precoder at 2 lines and 4 tones, with free streams, registers and RAM
# data, the header orders of the feedback RAM kept. It checks the contracts
# that the coefficient store proofs assume of the ingress and the
# feedforward, and set atomicity at the RAM ports, on every trace of 60 cycles
# from reset: a bounded proof of that depth. The first tone leaves flight in
# cycle 38 (cover task). Multipliers are cut to free values, which only
# widens the behaviour covered. A tone of two lines is one beat, so no tone
# is aborted at this size, and the abort side of the contracts is checked
# here only as a property that holds without aborts.
[tasks]
contract_bmc bmc
cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 70
timeout 1800

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -f rtl/cwk_pcd.f cwk_pcd_top_fv.sv --top cwk_pcd_top_fv
prep -flatten -top cwk_pcd_top_fv
cutpoint t:$mul
memory_map
opt -fast

[files]
rtl ../../rtl
cwk_pcd_top_fv.sv
