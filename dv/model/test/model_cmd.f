--timescale 1ns/1ps
rtl/fly_pkg.sv
dv/model/timing_mon_pkg.sv
dv/model/lpddr4_dev.sv
dv/model/timing_mon.sv
dv/model/test/tb_model_cmd.sv
