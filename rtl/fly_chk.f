rtl/fly_seq_chk.sv
rtl/fly_regs_chk.sv
rtl/fly_datapath_chk.sv
rtl/fly_cmd_queue_chk.sv
rtl/fly_axi_fe_chk.sv
rtl/fly_axi_fe_slots_chk.sv
rtl/fly_axi_fe_ar_chk.sv
rtl/fly_axi_fe_wr_chk.sv
rtl/fly_axi_fe_r_chk.sv
rtl/fly_sched_chk.sv
rtl/fly_refresh_chk.sv
