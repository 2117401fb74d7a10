--timescale 1ns/1ps
rtl/fly_pkg.sv
dv/model/phy_model.sv
dv/model/test/tb_model_phy.sv
