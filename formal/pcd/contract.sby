# Whole precoder with free streams, registers and RAM data, the header orders
# and tags of the feedback RAM kept, at 8 lines and 4 tones, where a tone is
# two beats and can be aborted after its first, and at 2 lines and 4 tones.
# Multipliers, feedback sums and row values, the feedforward's v reads and
# its lane sums are cut to free values, and the identity fill may end after
# any tone with the RAM holding identity sets from before reset. Each cut
# only widens the behaviour covered.
#
# Every task checks the unit contracts of tone start, flight and commit and
# set atomicity at the RAM ports. Both 8-line bmc tasks add no loss, bypass
# tag, whole tones and the set tag at the output port, and l8_order_bmc also
# order and bypass data, with the coefficient and APB streams idle. The bmc
# tasks check every trace from reset up to their depth, and the cover tasks
# show the cases reached within it.
[tasks]
l8_order_bmc bmc l8
l8_bmc bmc l8
l8_cover cover l8
l2_bmc bmc l2
l2_cover cover l2

[options]
bmc: mode bmc
l8_order_bmc: depth 15
l8_bmc: depth 24
l2_bmc: depth 36
cover: mode cover
l8_cover: depth 20
l2_cover: depth 40
timeout 1200

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
l8_order_bmc: read_slang -D CWK_PCD_FV_ORDER -D CWK_PCD_FV_PORT -D CWK_PCD_FV_STREAM_ONLY -D CWK_PCD_NUM_LINES=8 -D CWK_PCD_MAX_TONES=4 -f rtl/cwk_pcd.f cwk_pcd_contract_fv.sv --top cwk_pcd_contract_fv
l8_bmc: read_slang -D CWK_PCD_FV_PORT -D CWK_PCD_NUM_LINES=8 -D CWK_PCD_MAX_TONES=4 -f rtl/cwk_pcd.f cwk_pcd_contract_fv.sv --top cwk_pcd_contract_fv
l8_cover: read_slang -D CWK_PCD_FV_COVER_ABORT -D CWK_PCD_NUM_LINES=8 -D CWK_PCD_MAX_TONES=4 -f rtl/cwk_pcd.f cwk_pcd_contract_fv.sv --top cwk_pcd_contract_fv
l2_bmc: read_slang -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -f rtl/cwk_pcd.f cwk_pcd_contract_fv.sv --top cwk_pcd_contract_fv
l2_cover: read_slang -D CWK_PCD_FV_COVER_TONE -D CWK_PCD_NUM_LINES=2 -D CWK_PCD_MAX_TONES=4 -f rtl/cwk_pcd.f cwk_pcd_contract_fv.sv --top cwk_pcd_contract_fv
prep -flatten -top cwk_pcd_contract_fv
cutpoint t:$mul
cutpoint w:u_dut.u_feedback.sum_re w:u_dut.u_feedback.sum_im w:u_dut.u_feedback.row_v_value
cutpoint w:u_dut.fb_ff_v_rd_data w:u_dut.u_feedforward.lane_acc_re w:u_dut.u_feedforward.lane_acc_im
cutpoint w:u_dut.u_coef_store.fill_end
memory_map
opt -fast

[files]
rtl ../../rtl
cwk_pcd_contract_fv.sv
