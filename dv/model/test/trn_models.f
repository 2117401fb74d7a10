--timescale 1ns/1ps
rtl/fly_pkg.sv
rtl/fly_trn_pkg.sv
-f dv/model/trn_models.f
dv/model/test/tb_trn_models.sv
