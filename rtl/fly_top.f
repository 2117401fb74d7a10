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
rtl/fly_ram_rf.sv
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
rtl/fly_cmd_queue_rr.sv
rtl/fly_cmd_queue_rd.sv
rtl/fly_cmd_queue_wr.sv
rtl/fly_cmd_queue.sv
rtl/fly_sched_timing.sv
rtl/fly_sched_elig.sv
rtl/fly_sched_rules.sv
rtl/fly_sched_ctrl.sv
rtl/fly_sched_cand.sv
rtl/fly_sched_pick.sv
rtl/fly_sched.sv
rtl/fly_refresh_pick.sv
rtl/fly_refresh_mr4.sv
rtl/fly_refresh_rank.sv
rtl/fly_refresh_arb.sv
rtl/fly_refresh.sv
rtl/fly_datapath_align.sv
rtl/fly_datapath_wbuf.sv
rtl/fly_datapath_rret.sv
rtl/fly_datapath_rob.sv
rtl/fly_datapath.sv
rtl/fly_seq_event.sv
rtl/fly_seq_core.sv
rtl/fly_seq_bus.sv
rtl/fly_seq_phy.sv
rtl/fly_seq.sv
rtl/fly_regs_tim.sv
rtl/fly_regs.sv
rtl/fly_top.sv
