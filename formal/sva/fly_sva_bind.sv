module fly_sva_bind;

  bind fly_sched fly_sched_own_sva u_own_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .quiesce_req  (seq.quiesce_req),
    .quiesce_gnt  (seq.quiesce_gnt),
    .seq_valid    (seq.cmd_valid),
    .seq_cmd      (seq.cmd),
    .seq_issued   (seq.cmd_issued),
    .rd_issue     (qs.rd_issue),
    .wr_issue     (qs.wr_issue),
    .ref_ack      (refr.req_ack),
    .phy_cmd_valid(phy_cmd_valid),
    .phy_cmd      (phy_cmd)
  );

  bind fly_sched fly_sched_timing_sva u_timing_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .tim          (cfg.tim),
    .derate       (refr.derate),
    .phy_cmd_valid(phy_cmd_valid),
    .phy_cmd      (phy_cmd)
  );

  bind fly_sched fly_sched_hp_sva u_hp_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .tim         (cfg.tim),
    .derate      (refr.derate),
    .per_bank    (cfg.cfg.ref_per_bank),
    .traffic_en  (cfg.cfg.traffic_en),
    .quiesce_req (seq.quiesce_req),
    .ref_forced  (refr.req_forced),
    .ref_ack     (refr.req_ack),
    .ref_cmd     (refr.req_cmd),
    .escape      (escape),
    .rd_valid    (qs.rd_valid),
    .rd_entry    (qs.rd_entry),
    .wr_valid    (qs.wr_valid),
    .wr_entry    (qs.wr_entry),
    .rd_issue    (qs.rd_issue),
    .rd_issue_idx(qs.rd_issue_idx),
    .phy_cmd_valid(phy_cmd_valid),
    .phy_cmd     (phy_cmd)
  );

  bind fly_datapath fly_datapath_order_sva u_order_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .issue(issue),
    .rret (rret),
    .mrr  (mrr)
  );

  bind fly_seq fly_seq_progress_sva u_progress_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (u_core.state_q),
    .timeout        (u_core.timeout_q),
    .phy_busy       (u_phy.busy),
    .phy_init_start (phy_init_start),
    .phy_ctrlupd_req(phy_ctrlupd_req),
    .phy_phyupd_ack (phy_phyupd_ack)
  );

endmodule
