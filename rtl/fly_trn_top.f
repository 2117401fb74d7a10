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
rtl/fly_trn_ram.sv
rtl/fly_trn_regs.sv
rtl/fly_trn_ctl.sv
rtl/fly_trn_cmd.sv
rtl/fly_trn_cmp.sv
rtl/fly_trn_eye.sv
rtl/fly_trn_store.sv
rtl/fly_trn_track.sv
rtl/fly_trn_mux.sv
rtl/fly_trn_top.sv
