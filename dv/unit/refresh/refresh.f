rtl/fly_pkg.sv
rtl/fly_cfg_if.sv
rtl/fly_ref_if.sv
rtl/fly_mrr_if.sv
rtl/fly_status_if.sv
rtl/fly_refresh_pick.sv
rtl/fly_refresh_mr4.sv
rtl/fly_refresh_rank.sv
rtl/fly_refresh_arb.sv
rtl/fly_refresh.sv
rtl/fly_refresh_chk.sv
dv/unit/refresh/tb_refresh.sv
