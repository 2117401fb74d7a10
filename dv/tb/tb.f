--timescale 1ns/1ps
+incdir+dv/tb
-f rtl/fly_top.f
-f rtl/fly_chk.f
dv/model/timing_mon_pkg.sv
dv/model/lpddr4_dev.sv
dv/model/phy_model.sv
dv/model/timing_mon.sv
-f formal/sva/sva.f
dv/tb/fly_tb_pkg.sv
dv/tb/fly_tb_axi_master.sv
dv/tb/fly_tb_phy_mon.sv
dv/tb/fly_tb_cover.sv
dv/tb/fly_tb_test.sv
dv/tb/tb_top.sv
