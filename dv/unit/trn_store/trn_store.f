rtl/fly_pkg.sv
rtl/fly_trn_pkg.sv
rtl/fly_trn_cfg_if.sv
rtl/fly_trn_stat_if.sv
rtl/fly_trn_win_if.sv
rtl/fly_trn_code_if.sv
rtl/fly_trn_trial_if.sv
rtl/fly_trn_codes_if.sv
rtl/fly_trn_ld_if.sv
rtl/fly_trn_drift_if.sv
rtl/fly_trn_mon_if.sv
rtl/fly_trn_ram.sv
rtl/fly_trn_offset.sv
rtl/fly_trn_store_code.sv
rtl/fly_trn_store.sv
rtl/fly_trn_store_chk.sv
dv/unit/trn_store/tb_trn_store.sv
