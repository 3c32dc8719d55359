# Whole block at 2 lines and 4 tones. Every multiplier output, the rounded
# canceller outputs and the error former's energy sums are cut to free
# values, and each task cuts further the unit outputs its properties do not
# need. A cut only widens the behaviour the proofs cover.
#
# Prove tasks run k-induction to the depth given, with the harness's
# invariants proved alongside, and fail when the step does not close. Bmc
# tasks check every trace from reset up to their depth. epoch_prove takes
# the flight table lemma that flight_prove proves.
#
# The epoch and progress tasks take the monitor's verdict as a free input,
# so a pass starts a few cycles after reset. From reset, the first commit
# grant is reached in cycle 25, and the first finished pass and the first
# tone tagged with the pass's new epoch in cycle 29.
#
# host_bmc holds a host access to the waits the specification allows. Its
# check can fail from a few cycles after reset, so every step is a real
# search, and its depth is the one that ends within the time limit beside
# the other tasks. It covers the first pass and its first commits.
[tasks]
flight_prove prove
epoch_prove prove epoch
epoch_bmc bmc epoch
stream_prove prove stream
stream_bmc bmc stream
progress_prove prove progress
progress_bmc bmc progress
host_bmc bmc progress

[options]
prove: mode prove
prove: timeout 1200
flight_prove: depth 20
epoch_prove: depth 20
stream_prove: depth 4
progress_prove: depth 32
bmc: mode bmc
bmc: timeout 1200
epoch_bmc: depth 50
stream_bmc: depth 32
progress_bmc: depth 80
host_bmc: depth 42

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
flight_prove: read_slang -D CWK_VCE_FORMAL_FLIGHT -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
epoch_prove: read_slang -D CWK_VCE_FORMAL_PASS -D CWK_VCE_FORMAL_EPOCH -D CWK_VCE_FORMAL_FREE_VERDICT -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
epoch_bmc: read_slang -D CWK_VCE_FORMAL_PASS -D CWK_VCE_FORMAL_EPOCH -D CWK_VCE_FORMAL_FREE_VERDICT -D CWK_VCE_FORMAL_FLIGHT -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
stream_prove: read_slang -D CWK_VCE_FORMAL_STREAM -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
stream_bmc: read_slang -D CWK_VCE_FORMAL_STREAM -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
progress_prove: read_slang -D CWK_VCE_FORMAL_PASS -D CWK_VCE_FORMAL_PROGRESS -D CWK_VCE_FORMAL_FLIGHT -D CWK_VCE_FORMAL_FREE_VERDICT -D CWK_VCE_FORMAL_BUSY -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
progress_bmc: read_slang -D CWK_VCE_FORMAL_PASS -D CWK_VCE_FORMAL_PROGRESS -D CWK_VCE_FORMAL_FLIGHT -D CWK_VCE_FORMAL_FREE_VERDICT -D CWK_VCE_FORMAL_BUSY -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
host_bmc: read_slang -D CWK_VCE_FORMAL_PASS -D CWK_VCE_FORMAL_PROGRESS -D CWK_VCE_FORMAL_HOST_WAIT -D CWK_VCE_FORMAL_FLIGHT -D CWK_VCE_FORMAL_FREE_VERDICT -D CWK_VCE_FORMAL_BUSY -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
prep -flatten -top cwk_vce_formal
cutpoint t:$mul
cutpoint w:u_dut.u_canceller.u_out.round_y w:u_dut.u_error_former.energy_sum_s3 w:u_dut.u_error_former.power_sum_s3
# stream: only the ingress, the egress order path and the output register
stream: cutpoint w:u_dut.canc_all_res_valid w:u_dut.canc_all_res w:u_dut.canc_ing_lanes_free w:u_dut.lc_ing_sym_ready
stream: cutpoint w:u_dut.store_ing_commit_pending w:u_dut.store_ing_commit_tone w:u_dut.store_ing_epoch w:u_dut.store_ing_pass_active
stream: cutpoint w:u_dut.store_ing_committed_below w:u_dut.store_ing_tone_count w:u_dut.reg_all_cfg
stream: cutpoint w:u_dut.upd_store_commit_req w:u_dut.upd_store_commit_tone
# epoch: verdicts, symbol gate, egress credit, error writes and line sets free
epoch: cutpoint w:u_dut.mon_upd_valid w:u_dut.mon_upd_verdict w:u_dut.lc_ing_sym_ready w:u_dut.egr_ing_free
epoch: cutpoint w:u_dut.ef_store_wr_en w:u_dut.ef_store_wr_addr w:u_dut.lc_all_effective w:u_dut.canc_all_res_valid w:u_dut.canc_all_res
epoch: cutpoint w:u_dut.lc_reg_state w:u_dut.lc_reg_mask w:u_dut.lc_reg_pending w:u_dut.lc_reg_scale_lock w:u_dut.lc_all_batch w:u_dut.lc_all_joining
# progress: verdicts free, spaced by the harness
progress: cutpoint w:u_dut.mon_upd_valid w:u_dut.mon_upd_verdict
memory_map
opt -fast

[files]
rtl ../../rtl
cwk_vce_formal.sv
