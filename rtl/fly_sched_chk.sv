module fly_sched_chk
  import fly_pkg::*;
#(
    parameter int GRANT_LIMIT = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      phy_cmd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the code, ranks and bank are checked here
    input phy_cmd_t                  phy_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic                      fwd_valid,
    input logic                      rd_issue,
    input logic                      wr_issue,
    input logic                      ref_ack,
    input logic                      seq_issued,
    input logic                      seq_cmd_valid,
    input phy_cmd_t                  seq_cmd,
    input logic                      seq_source,
    input logic                      traffic_source,
    input logic                      quiesce_req,
    input logic                      quiesce_gnt,
    input logic                      ref_req_valid,
    input cmd_e                      ref_req_cmd,
    input logic      [   RANK_W-1:0] ref_req_rank,
    input logic      [   BANK_W-1:0] ref_req_bank,
    input logic      [NUM_RANKS-1:0] ref_rank_pd,
    input logic      [NUM_RANKS-1:0] ref_rank_sr,
    input logic      [NUM_RANKS-1:0] rank_pd,
    input logic      [NUM_RANKS-1:0] rank_sr,
    input logic                      issue_valid,
    input tag_kind_e                 issue_kind,
    input cmd_e                      issue_cmd,

    // picked entries, by their class and the marks of their banks
    input logic [RDQ_DEPTH-1:0] rd_pick,
    input logic [RDQ_DEPTH-1:0] rd_hp,
    input logic [RDQ_DEPTH-1:0] rd_row,
    input logic [RDQ_DEPTH-1:0] rd_kept,
    input logic [WRQ_DEPTH-1:0] wr_pick,
    input logic [WRQ_DEPTH-1:0] wr_hp,
    input logic [WRQ_DEPTH-1:0] wr_row,
    input logic [WRQ_DEPTH-1:0] wr_kept
);

  // no best-effort act or pre to a bank marked for a high-priority burst
  a_rd_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_pick & ~rd_hp & rd_row & rd_kept) == '0);

  a_wr_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_pick & ~wr_hp & wr_row & wr_kept) == '0);

  // one command per cycle
  a_one_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) !(phy_cmd_valid && fwd_valid));

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rd_issue, wr_issue, ref_ack, seq_issued}
  ));

  a_fwd_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_valid |-> issue_valid && (issue_kind == TAG_FWD));

  a_issue_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && (issue_kind != TAG_FWD) |-> phy_cmd_valid && (phy_cmd.cmd == issue_cmd));

  a_rd_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_issue |=> fwd_valid || (phy_cmd_valid && (phy_cmd.cmd == CMD_RD)));

  a_wr_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_issue |=> phy_cmd_valid && ((phy_cmd.cmd == CMD_WR) || (phy_cmd.cmd == CMD_MWR)));

  // the sequencer owns the bus while granted
  a_no_traffic_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiesce_gnt |-> !rd_issue && !wr_issue && !ref_ack);

  a_only_seq_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiesce_gnt |=> !fwd_valid && !traffic_source && (!phy_cmd_valid || seq_source));

  a_seq_only_granted :
  assert property (@(posedge clk) disable iff (!rst_n) seq_issued |-> quiesce_gnt);

  a_no_traffic_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiesce_req |=> !traffic_source && !fwd_valid);

  // grant within the limit
  logic [$clog2(GRANT_LIMIT + 2)-1:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n || !quiesce_req || quiesce_gnt) begin
      wait_count <= '0;
    end else if (wait_count != '1) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  a_grant_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count <= $bits(
      wait_count
  )'(GRANT_LIMIT));

  a_grant_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !quiesce_req |=> !quiesce_gnt);

  // power-down and self-refresh
  a_pd_only_pdx :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cmd_valid && ((phy_cmd.cs & (rank_pd | ref_rank_pd)) != '0)
    |-> phy_cmd.cmd == CMD_PDX);

  a_sr_only_srx :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cmd_valid && ((phy_cmd.cs & (rank_sr | ref_rank_sr)) != '0)
    |-> phy_cmd.cmd == CMD_SRX);

  a_cs_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) phy_cmd_valid |-> phy_cmd.cs != '0);

  // bank state from the command stream alone
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (phy_cmd_valid) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (phy_cmd.cs[r]) begin
          if (phy_cmd.cmd == CMD_ACT) begin
            open_q[r][phy_cmd.bank] <= 1'b1;
          end else if (phy_cmd.cmd == CMD_PRE) begin
            open_q[r][phy_cmd.bank] <= 1'b0;
          end else if (phy_cmd.cmd == CMD_PREAB) begin
            open_q[r] <= '0;
          end
        end
      end
    end
  end

  logic act_closed;
  logic cas_open;
  logic ref_closed;

  always_comb begin
    act_closed = 1'b1;
    cas_open   = 1'b1;
    ref_closed = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (phy_cmd.cs[r]) begin
        act_closed = act_closed && !open_q[r][phy_cmd.bank];
        cas_open   = cas_open && open_q[r][phy_cmd.bank];
        ref_closed = ref_closed && (open_q[r] == '0);
      end
    end
  end

  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cmd_valid && ((phy_cmd.cmd == CMD_ACT) || (phy_cmd.cmd == CMD_REFPB)) |-> act_closed);

  a_cas_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cmd_valid && ((phy_cmd.cmd == CMD_RD) || (phy_cmd.cmd == CMD_WR)
                   || (phy_cmd.cmd == CMD_MWR)) |-> cas_open);

  a_ref_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cmd_valid && ((phy_cmd.cmd == CMD_REFAB) || (phy_cmd.cmd == CMD_SRE)) |-> ref_closed);

  // the sequencer holds its command until it is issued
  a_seq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cmd_valid && !seq_issued |=> seq_cmd_valid && $stable(
      seq_cmd
  ));

  a_ack_live :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ack |-> ref_req_valid);

  a_ack_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_ack |=> !phy_cmd_valid || ((phy_cmd.cmd == $past(
      ref_req_cmd
  )) && (phy_cmd.cs == (NUM_RANKS'(1) << $past(
      ref_req_rank
  ))) && ((phy_cmd.cmd != CMD_REFPB) || (phy_cmd.bank == $past(
      ref_req_bank
  )))));

endmodule

bind fly_sched fly_sched_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .phy_cmd_valid (phy_cmd_valid),
    .phy_cmd       (phy_cmd),
    .fwd_valid     (fwd_q),
    .rd_issue      (qs.rd_issue),
    .wr_issue      (qs.wr_issue),
    .ref_ack       (refr.req_ack),
    .seq_issued    (seq.cmd_issued),
    .seq_cmd_valid (seq.cmd_valid),
    .seq_cmd       (seq.cmd),
    .seq_source    (seq_cmd_q),
    .traffic_source(traffic_cmd_q),
    .quiesce_req   (seq.quiesce_req),
    .quiesce_gnt   (seq.quiesce_gnt),
    .ref_req_valid (refr.req_valid),
    .ref_req_cmd   (refr.req_cmd),
    .ref_req_rank  (refr.req_rank),
    .ref_req_bank  (refr.req_bank),
    .ref_rank_pd   (refr.rank_pd),
    .ref_rank_sr   (refr.rank_sr),
    .rank_pd       (rank_pd_q),
    .rank_sr       (rank_sr_q),
    .issue_valid   (issue.valid),
    .issue_kind    (issue.kind),
    .issue_cmd     (issue.cmd),
    .rd_pick       (u_pick.u_rd_cand.sel),
    .rd_hp         (rd_hp),
    .rd_row        (rd_act | rd_pre),
    .rd_kept       (u_rules.rd_hp_keep_q),
    .wr_pick       (u_pick.u_wr_cand.sel),
    .wr_hp         (wr_hp),
    .wr_row        (wr_act | wr_pre),
    .wr_kept       (u_rules.wr_hp_keep_q)
);
