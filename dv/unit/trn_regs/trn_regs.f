rtl/fly_pkg.sv
rtl/fly_trn_pkg.sv
rtl/fly_trn_cfg_if.sv
rtl/fly_trn_stat_if.sv
rtl/fly_trn_win_if.sv
rtl/fly_trn_regs.sv
rtl/fly_trn_regs_chk.sv
dv/unit/trn_regs/tb_trn_regs.sv
dv/unit/trn_regs/trn_header_dpi.c
