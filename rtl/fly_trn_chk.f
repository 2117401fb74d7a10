rtl/fly_trn_mux_chk.sv
rtl/fly_trn_ctl_chk.sv
rtl/fly_trn_cmd_chk.sv
rtl/fly_trn_cmp_chk.sv
rtl/fly_trn_eye_chk.sv
rtl/fly_trn_store_chk.sv
rtl/fly_trn_track_chk.sv
rtl/fly_trn_regs_chk.sv
