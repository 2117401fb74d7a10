module fly_sched
  import fly_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // names the channel in the hierarchy only
    parameter int CH = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic              clk,
    input  logic              rst_n,
           fly_cfg_if.unit    cfg,
           fly_qs_if.sched    qs,
           fly_issue_if.sched issue,
           fly_ref_if.sched   refr,
           fly_seq_if.sched   seq,
    output logic              phy_cmd_valid,
    output phy_cmd_t          phy_cmd
);

  // timing checker and bank table
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            act_ok;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            pre_ok;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            rd_ok;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            wr_ok;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            mwr_ok;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            refpb_ok;
  logic     [NUM_RANKS-1:0]                           preab_ok;
  logic     [NUM_RANKS-1:0]                           refab_ok;
  logic     [NUM_RANKS-1:0]                           sre_ok;
  logic     [NUM_RANKS-1:0]                           pde_ok;
  logic     [NUM_RANKS-1:0]                           pdx_ok;
  logic     [NUM_RANKS-1:0]                           srx_ok;
  logic     [NUM_RANKS-1:0]                           mrr_ok;
  logic     [NUM_RANKS-1:0]                           mrw_ok;
  logic     [NUM_RANKS-1:0]                           zqlatch_ok;
  logic                                               fwd_ok;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            bank_open;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] bank_row;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            bank_idle;
  logic     [NUM_RANKS-1:0]                           rank_pd;
  logic     [NUM_RANKS-1:0]                           rank_sr;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  logic     [NUM_RANKS-1:0]                           rank_pd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     [NUM_RANKS-1:0]                           rank_sr_q;
  logic                                               xfer_idle;
  logic                                               rfc_busy;

  logic                                               cmd_valid_q;
  phy_cmd_t                                           cmd_q;
  logic                                               fwd_q;

  fly_sched_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .tim       (cfg.tim),
      .derate    (refr.derate),
      .idle_close(cfg.cfg.idle_close),
      .cmd_valid (cmd_valid_q),
      .cmd       (cmd_q),
      .fwd_valid (fwd_q),
      .act_ok    (act_ok),
      .pre_ok    (pre_ok),
      .rd_ok     (rd_ok),
      .wr_ok     (wr_ok),
      .mwr_ok    (mwr_ok),
      .refpb_ok  (refpb_ok),
      .preab_ok  (preab_ok),
      .refab_ok  (refab_ok),
      .sre_ok    (sre_ok),
      .pde_ok    (pde_ok),
      .pdx_ok    (pdx_ok),
      .srx_ok    (srx_ok),
      .mrr_ok    (mrr_ok),
      .mrw_ok    (mrw_ok),
      .zqlatch_ok(zqlatch_ok),
      .fwd_ok    (fwd_ok),
      .bank_open (bank_open),
      .bank_row  (bank_row),
      .bank_idle (bank_idle),
      .rank_pd   (rank_pd),
      .rank_sr   (rank_sr),
      .rank_pd_q (rank_pd_q),
      .rank_sr_q (rank_sr_q),
      .xfer_idle (xfer_idle),
      .rfc_busy  (rfc_busy)
  );

  // eligibility stage
  logic     [RDQ_DEPTH-1:0]                rd_cas;
  logic     [RDQ_DEPTH-1:0][   RANK_W-1:0] rd_rank;
  logic     [RDQ_DEPTH-1:0][   BANK_W-1:0] rd_bank;
  logic     [RDQ_DEPTH-1:0]                rd_hp;
  logic     [RDQ_DEPTH-1:0]                rd_old;
  logic     [WRQ_DEPTH-1:0][   RANK_W-1:0] wr_rank;
  logic     [WRQ_DEPTH-1:0][   BANK_W-1:0] wr_bank;
  logic     [WRQ_DEPTH-1:0]                wr_hp;
  logic     [WRQ_DEPTH-1:0]                wr_old;
  logic     [RDQ_DEPTH-1:0]                rd_act;
  logic     [RDQ_DEPTH-1:0]                rd_pre;
  logic     [RDQ_DEPTH-1:0]                rd_fwd;
  logic     [RDQ_DEPTH-1:0]                rd_ready;
  logic     [WRQ_DEPTH-1:0]                wr_cas;
  logic     [WRQ_DEPTH-1:0]                wr_act;
  logic     [WRQ_DEPTH-1:0]                wr_pre;
  logic     [WRQ_DEPTH-1:0]                wr_ready;
  logic     [NUM_RANKS-1:0]                hp_want;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0] pending;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_pending;
  logic     [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_kept;
  logic     [RDQ_DEPTH-1:0]                rd_live;
  logic     [RDQ_DEPTH-1:0]                rd_dram;
  logic     [RDQ_DEPTH-1:0]                rd_free;
  logic     [WRQ_DEPTH-1:0]                wr_live;
  logic     [WRQ_DEPTH-1:0]                wr_free;
  logic                                    hp_rd_ready;
  logic                                    hp_wr_ready;
  logic                                    old_rd_ready;
  logic                                    old_wr_ready;
  logic                                    old_any;
  logic                                    rd_ready_any;
  logic                                    wr_ready_any;
  logic                                    ref_want;
  logic                                    ref_ok;
  logic                                    ref_moot;
  logic                                    ref_prep;
  logic                                    ref_starts;
  logic                                    ref_forced;
  logic                                    ref_poll;
  phy_cmd_t                                ref_cmd;
  cmd_e                                    ref_req_cmd;
  logic     [   RANK_W-1:0]                ref_req_rank;
  logic     [   BANK_W-1:0]                ref_req_bank;
  logic                                    seq_want;
  logic                                    seq_ok;
  phy_cmd_t                                seq_cmd;
  logic                                    idle_want;
  logic     [   RANK_W-1:0]                idle_rank;
  logic     [   BANK_W-1:0]                idle_bank;
  logic     [NUM_RANKS-1:0]                wake_want;

  fly_sched_elig u_elig (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (qs.rd_valid),
      .rd_entry      (qs.rd_entry),
      .wr_valid      (qs.wr_valid),
      .wr_entry      (qs.wr_entry),
      .ref_valid     (refr.req_valid),
      .ref_cmd       (refr.req_cmd),
      .ref_rank      (refr.req_rank),
      .ref_bank      (refr.req_bank),
      .ref_forced    (refr.req_forced),
      .ref_rank_pd   (refr.rank_pd),
      .ref_rank_sr   (refr.rank_sr),
      .seq_valid     (seq.cmd_valid),
      .seq_cmd       (seq.cmd),
      .act_ok        (act_ok),
      .pre_ok        (pre_ok),
      .rd_ok         (rd_ok),
      .wr_ok         (wr_ok),
      .mwr_ok        (mwr_ok),
      .refpb_ok      (refpb_ok),
      .preab_ok      (preab_ok),
      .refab_ok      (refab_ok),
      .sre_ok        (sre_ok),
      .pde_ok        (pde_ok),
      .pdx_ok        (pdx_ok),
      .srx_ok        (srx_ok),
      .mrr_ok        (mrr_ok),
      .mrw_ok        (mrw_ok),
      .zqlatch_ok    (zqlatch_ok),
      .fwd_ok        (fwd_ok),
      .bank_open     (bank_open),
      .bank_row      (bank_row),
      .bank_idle     (bank_idle),
      .bank_pending  (pending),
      .bank_kept     (hp_kept),
      .rank_pd       (rank_pd),
      .rank_sr       (rank_sr),
      .rd_cas_q      (rd_cas),
      .rd_live_q     (rd_live),
      .rd_dram_q     (rd_dram),
      .rd_free_q     (rd_free),
      .wr_live_q     (wr_live),
      .wr_free_q     (wr_free),
      .rd_rank_q     (rd_rank),
      .rd_bank_q     (rd_bank),
      .rd_hp_q       (rd_hp),
      .rd_old_q      (rd_old),
      .wr_rank_q     (wr_rank),
      .wr_bank_q     (wr_bank),
      .wr_hp_q       (wr_hp),
      .wr_old_q      (wr_old),
      .rd_act_q      (rd_act),
      .rd_pre_q      (rd_pre),
      .rd_fwd_q      (rd_fwd),
      .rd_ok_q       (rd_ready),
      .wr_cas_q      (wr_cas),
      .wr_act_q      (wr_act),
      .wr_pre_q      (wr_pre),
      .wr_ok_q       (wr_ready),
      .hp_want_q     (hp_want),
      .ref_want_q    (ref_want),
      .ref_ok_q      (ref_ok),
      .ref_moot_q    (ref_moot),
      .ref_prep_q    (ref_prep),
      .ref_starts_q  (ref_starts),
      .ref_forced_q  (ref_forced),
      .ref_poll_q    (ref_poll),
      .ref_cmd_q     (ref_cmd),
      .ref_req_cmd_q (ref_req_cmd),
      .ref_req_rank_q(ref_req_rank),
      .ref_req_bank_q(ref_req_bank),
      .seq_want_q    (seq_want),
      .seq_ok_q      (seq_ok),
      .seq_cmd_q     (seq_cmd),
      .idle_want_q   (idle_want),
      .idle_rank_q   (idle_rank),
      .idle_bank_q   (idle_bank),
      .wake_want_q   (wake_want)
  );

  // per-entry rule masks
  logic [RDQ_DEPTH-1:0] rd_hp_act;
  logic [RDQ_DEPTH-1:0] rd_hp_pre;
  logic [RDQ_DEPTH-1:0] rd_hp_cas_other;
  logic [RDQ_DEPTH-1:0] rd_old_cas_other;
  logic [RDQ_DEPTH-1:0] rd_old_bank;
  logic [RDQ_DEPTH-1:0] rd_hp_hit;
  logic [RDQ_DEPTH-1:0] rd_rd_hit;
  logic [RDQ_DEPTH-1:0] rd_ref_target;
  logic [WRQ_DEPTH-1:0] wr_hp_act;
  logic [WRQ_DEPTH-1:0] wr_hp_pre;
  logic [WRQ_DEPTH-1:0] wr_hp_cas_other;
  logic [WRQ_DEPTH-1:0] wr_old_cas_other;
  logic [WRQ_DEPTH-1:0] wr_old_bank;
  logic [WRQ_DEPTH-1:0] wr_hp_hit;
  logic [WRQ_DEPTH-1:0] wr_wr_hit;
  logic [WRQ_DEPTH-1:0] wr_ref_target;

  fly_sched_rules u_rules (
      .clk(clk),
      .rst_n(rst_n),
      .rd_entry(qs.rd_entry),
      .wr_entry(qs.wr_entry),
      .ref_cmd(refr.req_cmd),
      .ref_rank(refr.req_rank),
      .ref_bank(refr.req_bank),
      .rd_live(rd_live),
      .rd_dram(rd_dram),
      .rd_free(rd_free),
      .rd_cas(rd_cas),
      .rd_act(rd_act),
      .rd_pre(rd_pre),
      .rd_hp(rd_hp),
      .rd_old(rd_old),
      .rd_rank(rd_rank),
      .rd_bank(rd_bank),
      .wr_live(wr_live),
      .wr_free(wr_free),
      .wr_cas(wr_cas),
      .wr_act(wr_act),
      .wr_pre(wr_pre),
      .wr_hp(wr_hp),
      .wr_old(wr_old),
      .wr_rank(wr_rank),
      .wr_bank(wr_bank),
      .rank_sr(rank_sr_q),
      .hp_keep(qs.rd_hp_keep),
      .hp_rd_ready(hp_rd_ready),
      .hp_wr_ready(hp_wr_ready),
      .old_rd_ready(old_rd_ready),
      .old_wr_ready(old_wr_ready),
      .old_any(old_any),
      .rd_ready_any(rd_ready_any),
      .wr_ready_any(wr_ready_any),
      .pending_q(pending),
      .hp_pending_q(hp_pending),
      .hp_kept(hp_kept),
      .rd_hp_act_q(rd_hp_act),
      .rd_hp_pre_q(rd_hp_pre),
      .rd_hp_cas_other_q(rd_hp_cas_other),
      .rd_old_cas_other_q(rd_old_cas_other),
      .rd_old_bank_q(rd_old_bank),
      .rd_hp_hit_q(rd_hp_hit),
      .rd_rd_hit_q(rd_rd_hit),
      .rd_ref_target_q(rd_ref_target),
      .wr_hp_act_q(wr_hp_act),
      .wr_hp_pre_q(wr_hp_pre),
      .wr_hp_cas_other_q(wr_hp_cas_other),
      .wr_old_cas_other_q(wr_old_cas_other),
      .wr_old_bank_q(wr_old_bank),
      .wr_hp_hit_q(wr_hp_hit),
      .wr_wr_hit_q(wr_wr_hit),
      .wr_ref_target_q(wr_ref_target)
  );

  // turns, age escape and quiesce
  logic write_turn;
  logic escape;
  logic drain;
  logic granted;
  logic hp_cas_q;
  logic be_cas_q;

  fly_sched_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_hi        (cfg.cfg.wr_hi),
      .wr_lo        (cfg.cfg.wr_lo),
      .wr_count     (qs.wr_count),
      .hp_rd_ready  (hp_rd_ready),
      .hp_wr_ready  (hp_wr_ready),
      .old_rd_ready (old_rd_ready),
      .old_wr_ready (old_wr_ready),
      .rd_ready_any (rd_ready_any),
      .wr_ready_any (wr_ready_any),
      .old_any      (old_any),
      .hp_cas_issued(hp_cas_q),
      .be_cas_issued(be_cas_q),
      .quiesce_req  (seq.quiesce_req),
      .xfer_idle    (xfer_idle),
      .rank_pd      (rank_pd),
      .cmd_on_bus   (cmd_valid_q),
      .write_turn   (write_turn),
      .escape       (escape),
      .drain        (drain),
      .granted      (granted)
  );

  // pick stage
  logic ref_same;

  assign ref_same = refr.req_valid && (refr.req_cmd == ref_req_cmd)
                 && (refr.req_rank == ref_req_rank) && (refr.req_bank == ref_req_bank);

  logic                      issue_valid_q;
  cmd_e                      issue_cmd_q;
  tag_kind_e                 issue_kind_q;
  logic      [   PORT_W-1:0] issue_port_q;
  logic      [   SLOT_W-1:0] issue_slot_q;
  logic      [WRQ_IDX_W-1:0] issue_widx_q;
  logic      [   RANK_W-1:0] issue_rank_q;
  mrr_dst_e                  issue_mrr_dst_q;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  logic                      seq_cmd_q;
  logic                      traffic_cmd_q;
  // verilator lint_on UNUSEDSIGNAL

  fly_sched_pick u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(qs.rd_valid),
      .rd_entry(qs.rd_entry),
      .rd_older(qs.rd_older),
      .wr_valid(qs.wr_valid),
      .wr_entry(qs.wr_entry),
      .wr_older(qs.wr_older),
      .rd_cas(rd_cas),
      .rd_rank(rd_rank),
      .rd_bank(rd_bank),
      .rd_hp_class(rd_hp),
      .rd_old_class(rd_old),
      .wr_rank(wr_rank),
      .wr_bank(wr_bank),
      .wr_hp_class(wr_hp),
      .wr_old_class(wr_old),
      .rd_act(rd_act),
      .rd_pre(rd_pre),
      .rd_fwd(rd_fwd),
      .rd_ok(rd_ready),
      .wr_cas(wr_cas),
      .wr_act(wr_act),
      .wr_pre(wr_pre),
      .wr_ok(wr_ready),
      .hp_want(hp_want),
      .rd_hp_act(rd_hp_act),
      .rd_hp_pre(rd_hp_pre),
      .rd_hp_cas_other(rd_hp_cas_other),
      .rd_old_cas_other(rd_old_cas_other),
      .rd_old_bank(rd_old_bank),
      .rd_hp_hit(rd_hp_hit),
      .rd_rd_hit(rd_rd_hit),
      .rd_ref_target(rd_ref_target),
      .wr_hp_act(wr_hp_act),
      .wr_hp_pre(wr_hp_pre),
      .wr_hp_cas_other(wr_hp_cas_other),
      .wr_old_cas_other(wr_old_cas_other),
      .wr_old_bank(wr_old_bank),
      .wr_hp_hit(wr_hp_hit),
      .wr_wr_hit(wr_wr_hit),
      .wr_ref_target(wr_ref_target),
      .hp_pending(hp_pending),
      .ref_want(ref_want),
      .ref_ok(ref_ok),
      .ref_moot(ref_moot),
      .ref_prep(ref_prep),
      .ref_starts(ref_starts),
      .ref_forced(ref_forced),
      .ref_poll(ref_poll),
      .ref_cmd(ref_cmd),
      .ref_same(ref_same),
      .seq_want(seq_want),
      .seq_ok(seq_ok),
      .seq_cmd(seq_cmd),
      .idle_want(idle_want),
      .idle_rank(idle_rank),
      .idle_bank(idle_bank),
      .wake_want(wake_want),
      .traffic_en(cfg.cfg.traffic_en),
      .ref_hold(seq.ref_hold),
      .quiesce_req(seq.quiesce_req),
      .drain(drain),
      .granted(granted),
      .write_turn(write_turn),
      .escape(escape),
      .rd_issue(qs.rd_issue),
      .rd_issue_idx(qs.rd_issue_idx),
      .wr_issue(qs.wr_issue),
      .wr_issue_idx(qs.wr_issue_idx),
      .ref_ack(refr.req_ack),
      .seq_issued(seq.cmd_issued),
      .cmd_valid_q(cmd_valid_q),
      .cmd_q(cmd_q),
      .fwd_q(fwd_q),
      .issue_valid_q(issue_valid_q),
      .issue_cmd_q(issue_cmd_q),
      .issue_kind_q(issue_kind_q),
      .issue_port_q(issue_port_q),
      .issue_slot_q(issue_slot_q),
      .issue_widx_q(issue_widx_q),
      .issue_rank_q(issue_rank_q),
      .issue_mrr_dst_q(issue_mrr_dst_q),
      .hp_cas_q(hp_cas_q),
      .be_cas_q(be_cas_q),
      .seq_cmd_q(seq_cmd_q),
      .traffic_cmd_q(traffic_cmd_q)
  );

  // phy command, low in reset
  assign phy_cmd_valid = cmd_valid_q && rst_n;
  assign phy_cmd       = cmd_q;

  // data path
  assign issue.valid   = issue_valid_q && rst_n;
  assign issue.cmd     = issue_cmd_q;
  assign issue.kind    = issue_kind_q;
  assign issue.port    = issue_port_q;
  assign issue.slot    = issue_slot_q;
  assign issue.widx    = issue_widx_q;
  assign issue.rank    = issue_rank_q;
  assign issue.mrr_dst = issue_mrr_dst_q;

  // refresh unit
  always_comb begin
    refr.cmd_valid    = cmd_valid_q;
    refr.cmd          = cmd_q;
    refr.bank_pending = pending;
    refr.bank_hp      = hp_pending;
    for (int r = 0; r < NUM_RANKS; r++) begin
      refr.rank_pending[r] = |pending[r];
    end
  end

  // sequencer
  assign seq.quiesce_gnt = granted;
  assign seq.rfc_busy    = rfc_busy;
  assign seq.rank_sr     = rank_sr_q;

endmodule
