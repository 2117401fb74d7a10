rtl/fly_pkg.sv
rtl/fly_cfg_if.sv
rtl/fly_chunk_if.sv
rtl/fly_grant_if.sv
rtl/fly_rret_if.sv
rtl/fly_wbuf_if.sv
rtl/fly_qs_if.sv
rtl/fly_issue_if.sv
rtl/fly_mrr_if.sv
rtl/fly_ref_if.sv
rtl/fly_seq_if.sv
rtl/fly_seq_regs_if.sv
rtl/fly_status_if.sv
rtl/fly_ram_sp.sv
rtl/fly_addr_map.sv
rtl/fly_axi_fe.sv
rtl/fly_cmd_queue.sv
rtl/fly_sched.sv
rtl/fly_refresh.sv
rtl/fly_datapath.sv
rtl/fly_seq.sv
rtl/fly_regs.sv
rtl/fly_top.sv
