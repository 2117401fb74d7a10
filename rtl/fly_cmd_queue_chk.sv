module fly_cmd_queue_chk
  import fly_pkg::*;
#(
  parameter int CH = 0
) (
  input logic clk,
  input logic rst_n,

  // insert side
  input logic      [NUM_PORTS-1:0][NUM_LANES-1:0] rd_req,
  input rd_chunk_t [NUM_PORTS-1:0][NUM_LANES-1:0] rd_cand,
  input logic      [NUM_PORTS-1:0][NUM_LANES-1:0] rd_gnt,
  input logic      [NUM_PORTS-1:0]                wr_req,
  input wr_beat_t  [NUM_PORTS-1:0]                beat,
  input logic      [NUM_PORTS-1:0]                wr_gnt,
  input logic      [NUM_PORTS-1:0]                wr_ask,

  // banks of high-priority bursts still entering
  input logic [NUM_PORTS-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hp_keep,
  input logic [NUM_PORTS-1:0]                               hp_keep_end,
  input logic [NUM_PORTS-1:0]                               hp_hold,

  // entries
  input logic       [RDQ_DEPTH-1:0]                rd_valid,
  input rdq_entry_t [RDQ_DEPTH-1:0]                rd_entry,
  input logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older,
  input logic       [RDQ_DEPTH-1:0]                rd_class_hp,
  input logic       [RDQ_DEPTH-1:0][WRQ_DEPTH-1:0] rd_dep,
  input logic       [  RDQ_IDX_W:0]                rd_used,
  input logic       [  RDQ_IDX_W:0]                rd_be_used,
  input logic                                      rd_drop,
  input logic                                      rd_drop_be,
  input logic       [WRQ_DEPTH-1:0]                ins_fwd,
  input logic       [WRQ_DEPTH-1:0]                wr_busy,
  input logic       [WRQ_DEPTH-1:0]                wr_live,
  input logic       [WRQ_DEPTH-1:0]                wr_latest,
  input logic       [WRQ_DEPTH-1:0]                wr_issued,
  input logic       [WRQ_DEPTH-1:0]                wr_full,
  input wrq_entry_t [WRQ_DEPTH-1:0]                wr_entry,
  input logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older,
  input logic       [WRQ_DEPTH-1:0][RDQ_DEPTH-1:0] wr_dep_rd,
  input logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_dep_wr,
  input logic       [  WRQ_IDX_W:0]                wr_count,
  input logic                                      wr_drop,
  input logic       [WRQ_DEPTH-1:0]                wr_release,

  // scheduler and write buffer
  input logic                 rd_issue,
  input logic [RDQ_IDX_W-1:0] rd_issue_idx,
  input logic                 wr_issue,
  input logic [WRQ_IDX_W-1:0] wr_issue_idx,
  input logic [WRQ_DEPTH-1:0] strb_full,
  input logic [WRQ_DEPTH-1:0] pending
);

  localparam int LANE_BE = 0;
  localparam int LANE_HP = 1;
  localparam int RDQ_BE_LIMIT = RDQ_DEPTH - RDQ_HP_RSV;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // derived views
  logic [WRQ_DEPTH-1:0] fwd_users;
  logic [WRQ_DEPTH-1:0] hp_waiters;
  logic [  RDQ_IDX_W:0] rd_popcount;
  logic [  RDQ_IDX_W:0] be_popcount;
  logic [  WRQ_IDX_W:0] wr_popcount;
  logic                 any_hp_req;
  logic                 any_hp_gnt;
  logic                 any_be_gnt;
  logic                 rd_room;
  logic [RDQ_DEPTH-1:0] rd_age_ok;
  logic [WRQ_DEPTH-1:0] wr_age_ok;
  logic [WRQ_DEPTH-1:0] wr_latest_ok;
  logic                 issue_fwd;
  logic [WRQ_IDX_W-1:0] issue_fwd_idx;

  always_comb begin
    fwd_users   = '0;
    hp_waiters  = '0;
    rd_popcount = '0;
    be_popcount = '0;
    wr_popcount = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      if (rd_valid[i] && rd_entry[i].fwd) begin
        fwd_users[rd_entry[i].fwd_idx] = 1'b1;
      end
      if (rd_valid[i] && rd_entry[i].hp) begin
        hp_waiters = hp_waiters | rd_dep[i];
      end
      rd_popcount = rd_popcount + (RDQ_IDX_W + 1)'(rd_valid[i]);
      be_popcount = be_popcount + (RDQ_IDX_W + 1)'(rd_valid[i] && !rd_class_hp[i]);
    end
    for (int k = 0; k < WRQ_DEPTH; k++) begin
      wr_popcount = wr_popcount + (WRQ_IDX_W + 1)'(wr_live[k]);
      if (wr_live[k] && wr_entry[k].hp) begin
        hp_waiters = hp_waiters | wr_dep_wr[k];
      end
    end
  end

  // age order is total among live entries, and one latest write per chunk
  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_age_ok[i] = 1'b1;
      for (int j = 0; j < RDQ_DEPTH; j++) begin
        if (j != i && rd_valid[j] && rd_older[i][j] == rd_older[j][i]) begin
          rd_age_ok[i] = 1'b0;
        end
      end
    end
    for (int k = 0; k < WRQ_DEPTH; k++) begin
      wr_age_ok[k]    = 1'b1;
      wr_latest_ok[k] = 1'b1;
      for (int m = 0; m < WRQ_DEPTH; m++) begin
        if (m != k && wr_live[m] && wr_older[k][m] == wr_older[m][k]) begin
          wr_age_ok[k] = 1'b0;
        end
        if (m != k && wr_latest[m] && wr_entry[m].addr == wr_entry[k].addr) begin
          wr_latest_ok[k] = 1'b0;
        end
      end
    end
  end

  assign rd_room       = rd_used < (RDQ_IDX_W + 1)'(RDQ_DEPTH);
  assign issue_fwd     = rd_issue && rd_entry[rd_issue_idx].fwd;
  assign issue_fwd_idx = rd_entry[rd_issue_idx].fwd_idx;

  always_comb begin
    any_hp_req = 1'b0;
    any_hp_gnt = 1'b0;
    any_be_gnt = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      any_hp_req = any_hp_req | rd_req[p][LANE_HP];
      any_hp_gnt = any_hp_gnt | rd_gnt[p][LANE_HP];
      any_be_gnt = any_be_gnt | rd_gnt[p][LANE_BE];
    end
  end

  // insert arbitration
  a_rd_grant_onehot :
  assert property ($onehot0(rd_gnt));
  a_rd_grant_request :
  assert property ((rd_gnt & ~rd_req) == '0);
  a_rd_grant_room :
  assert property (|rd_gnt |-> rd_room);
  a_rd_hp_first :
  assert property (any_hp_req && rd_room |-> any_hp_gnt);
  a_rd_be_reserve :
  assert property (any_be_gnt |-> rd_be_used < (RDQ_IDX_W + 1)'(RDQ_BE_LIMIT));
  a_wr_grant_onehot :
  assert property ($onehot0(wr_gnt));
  a_wr_grant_request :
  assert property ((wr_gnt & ~wr_req) == '0);
  a_wr_grant_work :
  assert property (|wr_req |-> |wr_gnt);

  // front end holds its requests until granted
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic open_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q <= 1'b0;
      end else if (wr_gnt[p]) begin
        open_q <= !beat[p].last;
      end
    end

    a_rd_channel :
    assert property (rd_gnt[p] != '0 |-> rd_cand[p][rd_gnt[p][LANE_HP]].ch == CH_W'(CH));
    a_wr_channel :
    assert property (wr_gnt[p] |-> beat[p].ch == CH_W'(CH));

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      a_rd_hold :
      assert property (rd_req[p][l] && !rd_gnt[p][l] |=> rd_req[p][l] && $stable(rd_cand[p][l]));
    end
    a_wr_hold :
    assert property (wr_ask[p] && !wr_gnt[p] |=> wr_ask[p] && $stable(beat[p]));
    a_wr_first_free :
    assert property (wr_gnt[p] && beat[p].first |-> !(&wr_busy));
    a_wr_chunk_order :
    assert property (wr_gnt[p] |-> beat[p].first == !open_q);
  end

  // scheduler issues only what is ready
  a_rd_issue_ready :
  assert property (rd_issue |-> rd_valid[rd_issue_idx] && !rd_entry[rd_issue_idx].blocked);
  a_wr_issue_ready :
  assert property (wr_issue |-> wr_live[wr_issue_idx] && !wr_entry[wr_issue_idx].blocked);

  // write buffer marks issued and forwarded entries pending two cycles after the issue
  a_pending_write :
  assert property (wr_issue |-> ##2 pending[$past(wr_issue_idx, 2)]);
  a_pending_forward :
  assert property (issue_fwd |-> ##2 pending[$past(issue_fwd_idx, 2)]);

  // occupancy
  a_rd_count :
  assert property (rd_used == rd_popcount + (RDQ_IDX_W + 1)'(rd_drop));
  a_rd_be_count :
  assert property (rd_be_used == be_popcount + (RDQ_IDX_W + 1)'(rd_drop_be));
  a_wr_count :
  assert property (wr_count == wr_popcount + (WRQ_IDX_W + 1)'(wr_drop));

  // a new forward only matches an unissued write, which is never released
  a_release_no_new_forward :
  assert property ((wr_release & ins_fwd) == '0);

  // entries
  for (genvar i = 0; i < RDQ_DEPTH; i++) begin : g_rd
    a_fwd_source :
    assert property (rd_valid[i] && rd_entry[i].fwd |-> wr_busy[rd_entry[i].fwd_idx]);
    a_fwd_unblocked :
    assert property (rd_valid[i] && rd_entry[i].fwd |-> rd_dep[i] == '0);
    a_dep_live :
    assert property (rd_valid[i] |-> (rd_dep[i] & ~wr_live) == '0);
    a_rd_dead_clean :
    assert property (!rd_valid[i] |-> rd_dep[i] == '0);
    a_rd_age_order :
    assert property (rd_valid[i] |-> rd_age_ok[i]);
  end

  for (genvar k = 0; k < WRQ_DEPTH; k++) begin : g_wr
    a_release_safe :
    assert property (wr_busy[k] ##1 !wr_busy[k] |-> !fwd_users[k] && $past(
        wr_issued[k] && !pending[k]
    ));
    a_dep_rd_live :
    assert property (wr_live[k] |-> (wr_dep_rd[k] & ~rd_valid) == '0);
    a_dep_wr_live :
    assert property (wr_live[k] |-> (wr_dep_wr[k] & ~wr_live) == '0);
    a_full_agrees :
    assert property (wr_live[k] && $past(wr_live[k]) |-> wr_full[k] == strb_full[k]);
    a_promote :
    assert property (hp_waiters[k] && wr_live[k] && !(wr_issue && wr_issue_idx == k)
                                 |=> wr_entry[k].hp || !wr_live[k]);
    a_one_latest :
    assert property (wr_latest[k] |-> wr_latest_ok[k]);
    a_wr_age_order :
    assert property (wr_live[k] |-> wr_age_ok[k]);
  end

  // burst marks
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_keep
    logic [NUM_RANKS-1:0][NUM_BANKS-1:0] entering;
    logic [NUM_RANKS-1:0][NUM_BANKS-1:0] entering_q;
    logic [NUM_RANKS-1:0][NUM_BANKS-1:0] keep_q;
    logic                                set_q;

    always_comb begin
      entering = '0;
      entering[rd_cand[p][LANE_HP].addr.rank][rd_cand[p][LANE_HP].addr.bank] = 1'b1;
    end

    always_ff @(posedge clk) begin
      entering_q <= entering;
      keep_q     <= hp_keep[p];
      set_q      <= rd_gnt[p][LANE_HP] && !hp_keep_end[p] && hp_hold[p];
    end

    // cleared once the last chunk has entered a queue, raised only for an entering chunk's bank
    assert property (hp_keep_end[p] |=> hp_keep[p] == '0);
    // a burst without marks, or whose r has stalled, holds no bank
    a_keep_hold :
    assert property (!hp_hold[p] |=> hp_keep[p] == '0);
    assert property ((hp_keep[p] & ~keep_q) != '0 |-> set_q && ((hp_keep[p] & ~keep_q) == entering_q));
  end

endmodule

bind fly_cmd_queue fly_cmd_queue_chk #(
  .CH(CH)
) u_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .rd_req      (rd_req),
  .rd_cand     (rd_cand),
  .rd_gnt      (rd_gnt),
  .wr_req      (wr_req),
  .beat        (beat),
  .wr_gnt      (wr_gnt),
  .wr_ask      (wr_ask),
  .hp_keep     (hp_keep_q),
  .hp_keep_end (hp_keep_end),
  .hp_hold     (hp_hold),
  .rd_valid    (rd_valid),
  .rd_entry    (qs.rd_entry),
  .rd_older    (qs.rd_older),
  .rd_class_hp (u_rd.class_hp_q),
  .rd_dep      (u_rd.dep_q),
  .rd_used     (rd_used),
  .rd_be_used  (rd_be_used),
  .rd_drop     (u_rd.drop_q),
  .rd_drop_be  (u_rd.drop_be),
  .ins_fwd     (ins_fwd),
  .wr_busy     (wr_busy),
  .wr_live     (wr_live),
  .wr_latest   (wr_latest),
  .wr_issued   (u_wr.issued_q),
  .wr_full     (wr_full),
  .wr_entry    (qs.wr_entry),
  .wr_older    (qs.wr_older),
  .wr_dep_rd   (u_wr.dep_rd_q),
  .wr_dep_wr   (u_wr.dep_wr_q),
  .wr_count    (qs.wr_count),
  .wr_drop     (u_wr.drop_q),
  .wr_release  (u_wr.release_now),
  .rd_issue    (qs.rd_issue),
  .rd_issue_idx(qs.rd_issue_idx),
  .wr_issue    (qs.wr_issue),
  .wr_issue_idx(qs.wr_issue_idx),
  .strb_full   (wbuf.strb_full),
  .pending     (wbuf.pending)
);
