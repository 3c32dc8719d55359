# Coefficient store at 2 lines and 4 tones. The prove task is k-induction
# of depth 24, so its result holds at every depth. The bmc task checks 40
# cycles from reset, and the cover task shows each case reachable.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 24
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 cwk_vce_pkg.sv cwk_vce_store_flight.sv cwk_vce_store_host.sv cwk_vce_coef_store.sv cwk_vce_coef_store_fv.sv --top cwk_vce_coef_store_fv
prep -top cwk_vce_coef_store_fv

[files]
../../rtl/cwk_vce_pkg.sv
../../rtl/cwk_vce_store_flight.sv
../../rtl/cwk_vce_store_host.sv
../../rtl/cwk_vce_coef_store.sv
cwk_vce_coef_store_fv.sv
