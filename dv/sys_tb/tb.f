--timescale 1ns/1ps
+incdir+dv/sys_tb
-f rtl/fly_top.f
-f rtl/fly_chk.f
-f rtl/fly_trn_top.f
dv/model/timing_mon_pkg.sv
dv/model/timing_mon.sv
dv/tb/fly_tb_pkg.sv
-f dv/model/trn_models.f
dv/trn_tb/trn_tb_pkg.sv
dv/trn_tb/trn_tb_apb.sv
dv/tb/fly_tb_axi_master.sv
dv/sys_tb/sys_tb_test.sv
dv/sys_tb/tb_sys.sv
