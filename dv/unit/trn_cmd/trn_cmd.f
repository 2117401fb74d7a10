--timescale 1ns/1ps
rtl/fly_pkg.sv
rtl/fly_trn_pkg.sv
rtl/fly_trn_cfg_if.sv
rtl/fly_trn_bus_if.sv
rtl/fly_trn_rd_if.sv
rtl/fly_trn_op_if.sv
rtl/fly_trn_exp_if.sv
rtl/fly_trn_res_if.sv
rtl/fly_trn_lfsr.sv
rtl/fly_trn_cmd_line.sv
rtl/fly_trn_cmd.sv
rtl/fly_trn_cmp_expect.sv
rtl/fly_trn_cmp.sv
rtl/fly_trn_cmd_chk.sv
rtl/fly_trn_cmp_chk.sv
dv/unit/trn_cmd/tb_trn_cmd.sv
