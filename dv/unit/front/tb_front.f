rtl/cwk_vce_pkg.sv
rtl/cwk_cmul.sv
rtl/cwk_round_sat.sv
rtl/cwk_fifo_sync.sv
rtl/cwk_vce_ingress.sv
rtl/cwk_vce_feq.sv
rtl/cwk_vce_egress.sv
rtl/chk/cwk_fifo_sync_chk.sv
rtl/chk/cwk_vce_ingress_chk.sv
rtl/chk/cwk_vce_feq_chk.sv
rtl/chk/cwk_vce_egress_chk.sv
dv/unit/front/tb_front.sv
