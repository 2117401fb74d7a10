+incdir+dv/unit/trn_track
rtl/fly_pkg.sv
rtl/fly_trn_pkg.sv
rtl/fly_trn_cfg_if.sv
rtl/fly_trn_stat_if.sv
rtl/fly_trn_mon_if.sv
rtl/fly_trn_res_if.sv
rtl/fly_trn_code_if.sv
rtl/fly_trn_codes_if.sv
rtl/fly_trn_trk_if.sv
rtl/fly_trn_drift_if.sv
rtl/fly_trn_offset.sv
rtl/fly_trn_track_rank.sv
rtl/fly_trn_div.sv
rtl/fly_trn_track_osc.sv
rtl/fly_trn_track_vote.sv
rtl/fly_trn_track.sv
rtl/fly_trn_track_chk.sv
dv/unit/trn_track/tb_trn_track.sv
formal/sva/fly_trn_track_sva.sv
formal/sva/fly_trn_div_sva.sv
