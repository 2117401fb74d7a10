--timescale 1ns/1ps
+incdir+dv/trn_tb
-f rtl/fly_trn_top.f
-f rtl/fly_trn_chk.f
formal/sva/fly_trn_ctl_window_sva.sv
dv/tb/fly_tb_pkg.sv
-f dv/model/trn_models.f
dv/trn_tb/trn_tb_pkg.sv
dv/trn_tb/trn_tb_apb.sv
dv/trn_tb/trn_tb_mc.sv
dv/trn_tb/trn_tb_test.sv
dv/trn_tb/trn_tb_cover.sv
dv/trn_tb/tb_trn_top.sv
