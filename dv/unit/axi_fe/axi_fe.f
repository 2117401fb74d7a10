rtl/fly_pkg.sv
rtl/fly_cfg_if.sv
rtl/fly_chunk_if.sv
rtl/fly_grant_if.sv
rtl/fly_rret_if.sv
rtl/fly_addr_map.sv
rtl/fly_axi_fe_decode.sv
rtl/fly_axi_fe_beat.sv
rtl/fly_axi_fe_head.sv
rtl/fly_axi_fe_ar.sv
rtl/fly_axi_fe_lane.sv
rtl/fly_axi_fe_slots.sv
rtl/fly_axi_fe_r.sv
rtl/fly_axi_fe_wr.sv
rtl/fly_axi_fe.sv
rtl/fly_axi_fe_chk.sv
rtl/fly_axi_fe_slots_chk.sv
rtl/fly_axi_fe_ar_chk.sv
rtl/fly_axi_fe_wr_chk.sv
rtl/fly_axi_fe_r_chk.sv
dv/unit/axi_fe/tb_axi_fe.sv
