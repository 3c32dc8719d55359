rtl/cwk_vce_pkg.sv
rtl/cwk_ram_1r1w.sv
rtl/cwk_cmul.sv
rtl/cwk_vce_upd_seq.sv
rtl/cwk_vce_upd_step.sv
rtl/cwk_vce_upd_join.sv
rtl/cwk_vce_upd_word_pos.sv
rtl/cwk_vce_upd_lms.sv
rtl/cwk_vce_upd_commit.sv
rtl/cwk_vce_upd_feq.sv
rtl/cwk_round_sat.sv
rtl/cwk_vce_upd_fold.sv
rtl/cwk_vce_updater.sv
rtl/chk/cwk_vce_updater_chk.sv
dv/unit/updater/tb_updater.sv
