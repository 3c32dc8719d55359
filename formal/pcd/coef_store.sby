# Coefficient store at 2 lines and 4 tones, in an environment that keeps
# the ingress and feedforward contracts. The prove tasks run property
# directed reachability, so a pass holds at every depth. The bmc task checks
# every trace of 32 cycles from reset with all properties and with the data
# of the committed words, which is proved to that depth only: two packets
# staged in turn and both their commits fit in it after the 12-cycle fill.
# The cover task shows each meeting case reachable.
[tasks]
atomicity_prove prove atomicity
no_loss_prove prove no_loss
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32
timeout 900

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
atomicity: read_slang -D CWK_PCD_FV_ATOMICITY -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -f files.f --top cwk_pcd_coef_store_fv
no_loss: read_slang -D CWK_PCD_FV_NO_LOSS -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -f files.f --top cwk_pcd_coef_store_fv
bmc: read_slang -D CWK_PCD_FV_ATOMICITY -D CWK_PCD_FV_NO_LOSS -D CWK_PCD_FV_DATA -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -f files.f --top cwk_pcd_coef_store_fv
cover: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -f files.f --top cwk_pcd_coef_store_fv
prep -top cwk_pcd_coef_store_fv
memory_map
opt -fast

[files]
../../rtl/cwk_pcd_pkg.sv
../../rtl/cwk_ram_1r1w.sv
../../rtl/cwk_pcd_coef_store_intake.sv
../../rtl/cwk_pcd_coef_store_flight.sv
../../rtl/cwk_pcd_coef_store_commit.sv
../../rtl/cwk_pcd_coef_store.sv
cwk_pcd_coef_store_fv.sv

[file files.f]
cwk_pcd_pkg.sv
cwk_ram_1r1w.sv
cwk_pcd_coef_store_intake.sv
cwk_pcd_coef_store_flight.sv
cwk_pcd_coef_store_commit.sv
cwk_pcd_coef_store.sv
cwk_pcd_coef_store_fv.sv
