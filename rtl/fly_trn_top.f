rtl/fly_pkg.sv
rtl/fly_trn_pkg.sv
rtl/fly_trn_cfg_if.sv
rtl/fly_trn_stat_if.sv
rtl/fly_trn_win_if.sv
rtl/fly_trn_own_if.sv
rtl/fly_trn_bus_if.sv
rtl/fly_trn_rd_if.sv
rtl/fly_trn_mon_if.sv
rtl/fly_trn_op_if.sv
rtl/fly_trn_exp_if.sv
rtl/fly_trn_res_if.sv
rtl/fly_trn_eye_if.sv
rtl/fly_trn_code_if.sv
rtl/fly_trn_trial_if.sv
rtl/fly_trn_codes_if.sv
rtl/fly_trn_ld_if.sv
rtl/fly_trn_trk_if.sv
rtl/fly_trn_drift_if.sv
rtl/fly_trn_ram.sv
rtl/fly_trn_offset.sv
rtl/fly_trn_regs.sv
rtl/fly_trn_ctl_pll.sv
rtl/fly_trn_ctl_fc.sv
rtl/fly_trn_ctl_win.sv
rtl/fly_trn_ctl_issue.sv
rtl/fly_trn_ctl_sweep.sv
rtl/fly_trn_ctl_range.sv
rtl/fly_trn_ctl_run.sv
rtl/fly_trn_ctl_job.sv
rtl/fly_trn_ctl_osc.sv
rtl/fly_trn_ctl.sv
rtl/fly_trn_lfsr.sv
rtl/fly_trn_cmd_line.sv
rtl/fly_trn_cmp_expect.sv
rtl/fly_trn_cmd.sv
rtl/fly_trn_cmp.sv
rtl/fly_trn_eye_bit.sv
rtl/fly_trn_eye_wr.sv
rtl/fly_trn_eye.sv
rtl/fly_trn_store_code.sv
rtl/fly_trn_store.sv
rtl/fly_trn_track_rank.sv
rtl/fly_trn_div.sv
rtl/fly_trn_track_osc.sv
rtl/fly_trn_track_vote.sv
rtl/fly_trn_track.sv
rtl/fly_trn_mux.sv
rtl/fly_trn_top.sv
