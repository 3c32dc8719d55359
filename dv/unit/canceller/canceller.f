rtl/cwk_vce_pkg.sv
rtl/cwk_cmul.sv
rtl/cwk_round_sat.sv
rtl/cwk_fifo_sync.sv
rtl/cwk_vce_canc_seq.sv
rtl/cwk_vce_canc_lane.sv
rtl/cwk_vce_canc_out.sv
rtl/cwk_vce_canceller.sv
rtl/chk/cwk_fifo_sync_chk.sv
rtl/chk/cwk_vce_canceller_chk.sv
rtl/chk/cwk_vce_canc_lane_chk.sv
dv/unit/canceller/canc_ref_pkg.sv
dv/unit/canceller/tb_canceller.sv
