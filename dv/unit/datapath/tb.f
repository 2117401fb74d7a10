rtl/fly_pkg.sv
rtl/fly_cfg_if.sv
rtl/fly_rret_if.sv
rtl/fly_wbuf_if.sv
rtl/fly_issue_if.sv
rtl/fly_mrr_if.sv
rtl/fly_ram_rf.sv
rtl/fly_datapath_align.sv
rtl/fly_datapath_wbuf.sv
rtl/fly_datapath_rret.sv
rtl/fly_datapath_rob.sv
rtl/fly_datapath.sv
rtl/fly_datapath_chk.sv
dv/unit/datapath/tb_datapath.sv
