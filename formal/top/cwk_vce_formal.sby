# Whole block at 2 lines and 4 tones. Every multiplier output, the rounded
# canceller outputs and the error former's energy sums are cut to free
# values, which only widens the behaviour the proofs cover.
#
# Prove tasks run PDR and fail when it has not decided every property within
# the timeout. Bmc tasks check every trace from reset up to their depth.
# No commit grant is reached within 100 cycles of reset, so epoch_bmc and
# progress_bmc check host and zero-fill writes, flight and host waits, but
# not the commit-related properties.
[tasks]
flight_prove prove
epoch_prove prove
epoch_bmc bmc
stream_prove prove
stream_bmc bmc
progress_prove prove
progress_bmc bmc

[options]
prove: mode prove
prove: timeout 300
flight_prove: timeout 420
bmc: mode bmc
stream_bmc: depth 17
epoch_bmc: depth 100
progress_bmc: depth 100

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
flight_prove: read_slang -D CWK_VCE_FORMAL_FLIGHT -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
epoch_prove: read_slang -D CWK_VCE_FORMAL_EPOCH -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
epoch_bmc: read_slang -D CWK_VCE_FORMAL_EPOCH -D CWK_VCE_FORMAL_FLIGHT -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
stream_prove: read_slang -D CWK_VCE_FORMAL_STREAM -D CWK_VCE_FORMAL_QUIET -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
stream_bmc: read_slang -D CWK_VCE_FORMAL_STREAM -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
progress_prove: read_slang -D CWK_VCE_FORMAL_PROGRESS -D CWK_VCE_FORMAL_BUSY -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
progress_bmc: read_slang -D CWK_VCE_FORMAL_PROGRESS -D CWK_VCE_FORMAL_BUSY -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -f rtl/cwk_vce.f cwk_vce_formal.sv --top cwk_vce_formal
prep -flatten -top cwk_vce_formal
cutpoint t:$mul
cutpoint w:u_dut.u_canceller.u_out.round_y w:u_dut.u_error_former.energy_sum_s3 w:u_dut.u_error_former.power_sum_s3
memory_map
opt -fast

[files]
rtl ../../rtl
cwk_vce_formal.sv
