rtl/fly_pkg.sv
rtl/fly_trn_pkg.sv
rtl/fly_trn_own_if.sv
rtl/fly_trn_bus_if.sv
rtl/fly_trn_rd_if.sv
rtl/fly_trn_mon_if.sv
rtl/fly_trn_mux.sv
rtl/fly_trn_mux_chk.sv
formal/sva/fly_trn_mux_sva.sv
dv/unit/trn_mux/tb_trn_mux.sv
