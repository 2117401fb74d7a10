module fly_refresh_chk
  import fly_pkg::*;
#(
    parameter int DEBT_W = 6
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       two_ranks,
    input logic                                       per_bank,
    input logic        [          3:0]                postpone_limit,
    input logic        [          3:0]                pullin_limit,
    input logic                                       req_valid,
    input cmd_e                                       req_cmd,
    input logic        [   RANK_W-1:0]                req_rank,
    input logic        [NUM_RANKS-1:0]                rank_enable,
    input logic        [NUM_RANKS-1:0]                cand_owed,
    input logic        [NUM_RANKS-1:0]                cand_forced,
    input logic                                       switch_ok,
    input logic        [   BANK_W-1:0]                req_bank,
    input logic                                       req_forced,
    input logic                                       req_ack,
    input logic        [NUM_RANKS-1:0]                rank_pd,
    input logic        [NUM_RANKS-1:0]                rank_sr,
    input logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_hp,
    input logic                                       cmd_valid,
    input cmd_e                                       cmd,
    input logic        [NUM_RANKS-1:0]                cmd_cs,
    input logic        [   BANK_W-1:0]                cmd_bank,
    input logic                                       switch_wait,
    input logic        [NUM_RANKS-1:0]                pb_room,
    input logic        [NUM_RANKS-1:0]                pair_room,
    input logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] row_early,
    input logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] row_kept,
    input logic signed [   DEBT_W-1:0]                debt          [NUM_RANKS],
    input logic        [          3:0]                exit_owed     [NUM_RANKS],
    input logic                                       ev_overdue
);

  localparam logic signed [DEBT_W-1:0] DEBT_TOP = DEBT_W'(15);
  localparam logic signed [DEBT_W-1:0] DEBT_DEVICE = DEBT_W'(8);

  logic                                       power_moved;
  logic                                       power_moved_q;
  logic                                       any_past_limit;
  logic                                       any_near_limit;
  logic signed [   DEBT_W-1:0]                switch_top;
  logic        [          7:0]                limits_q;
  logic        [          7:0]                limits_qq;
  logic                                       limits_steady;
  logic        [NUM_RANKS-1:0]                rank_enable_q;
  logic        [   RANK_W-1:0]                req_rank_q;
  logic        [NUM_RANKS-1:0]                pd_q;
  logic        [NUM_RANKS-1:0]                sr_q;
  logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_hp_q;
  logic signed [   DEBT_W-1:0]                debt_q         [NUM_RANKS];
  logic                                       req_valid_q;
  logic                                       req_forced_q;
  logic                                       req_ack_q;
  cmd_e                                       req_cmd_q;
  logic        [   BANK_W-1:0]                req_bank_q;
  logic                                       switch_wait_q;
  logic        [NUM_RANKS-1:0]                pb_room_q;
  logic        [NUM_RANKS-1:0]                pair_room_q;
  logic                                       row_room_out;
  logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_row;
  logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] open_row;
  logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_row_q;
  logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_row_qq;
  logic                                       req_kept;

  // history
  always_ff @(posedge clk) begin
    rank_enable_q <= rank_enable;
    req_rank_q    <= req_rank;
    pd_q          <= rank_pd;
    sr_q          <= rank_sr;
    bank_hp_q     <= bank_hp;
    debt_q        <= debt;
    power_moved_q <= power_moved;
    limits_q      <= {pullin_limit, postpone_limit};
    limits_qq     <= limits_q;
    req_valid_q   <= req_valid;
    req_forced_q  <= req_forced;
    req_ack_q     <= req_ack;
    req_cmd_q     <= req_cmd;
    req_bank_q    <= req_bank;
    switch_wait_q <= switch_wait;
    pb_room_q     <= pb_room;
    pair_room_q   <= pair_room;
    hp_row_q      <= hp_row;
    hp_row_qq     <= hp_row_q;
  end

  // a bank's row is held for a high-priority read that opened it or found it open, unless its
  // rank forced the bank's REFpb early at a low lead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hp_row <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (!bank_hp[r][b]) begin
            hp_row[r][b] <= 1'b0;
          end else if (cmd_valid && cmd_cs[r] && (cmd_bank == BANK_W'(b)) && (cmd == CMD_ACT)) begin
            hp_row[r][b] <= !row_early[r][b];
          end else if (cmd_valid && cmd_cs[r] && ((cmd == CMD_PREAB)
                       || ((cmd == CMD_PRE) && (cmd_bank == BANK_W'(b))))) begin
            hp_row[r][b] <= 1'b0;
          end else if (!bank_hp_q[r][b] && open_row[r][b] && !row_early[r][b]) begin
            hp_row[r][b] <= 1'b1;
          end
        end
      end
    end
  end

  // open rows from the command broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_row <= '0;
    end else if (cmd_valid) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (cmd_cs[r] && ((cmd == CMD_PREAB) || ((cmd == CMD_PRE) && (cmd_bank == BANK_W'(b))))) begin
            open_row[r][b] <= 1'b0;
          end else if (cmd_cs[r] && (cmd == CMD_ACT) && (cmd_bank == BANK_W'(b))) begin
            open_row[r][b] <= 1'b1;
          end
        end
      end
    end
  end

  // a forced request held over from the cycle before
  assign req_kept = req_valid_q && req_forced_q && !req_ack_q && (req_cmd == req_cmd_q)
                 && (req_rank == req_rank_q) && (req_bank == req_bank_q);

  // the thresholds follow a limit change two cycles late
  assign limits_steady = (limits_q == {pullin_limit, postpone_limit}) && (limits_qq == limits_q);

  assign power_moved = (rank_pd != pd_q) || (rank_sr != sr_q);

  always_comb begin
    any_past_limit = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (debt[r] > $signed(DEBT_W'(postpone_limit))) begin
        any_past_limit = 1'b1;
      end
    end
  end

  // a ready channel has no rank within one unit of the limit, all taken a cycle back as switch_ok is
  always_comb begin
    switch_top = $signed(DEBT_W'(postpone_limit)) - DEBT_W'(2);
    if (switch_top < -$signed(DEBT_W'(pullin_limit))) begin
      switch_top = -$signed(DEBT_W'(pullin_limit));
    end
    any_near_limit = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rank_enable_q[r] && !sr_q[r] && (debt_q[r] > switch_top)) begin
        any_near_limit = 1'b1;
      end
    end
  end

  // handshake
  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_ack |-> req_valid);

  a_forced_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_forced && (req_cmd != CMD_MRR) && !req_ack && !power_moved
    && cand_forced[req_rank] && !((req_cmd == CMD_REFPB) && row_kept[req_rank][req_bank])
    |=> (req_valid && req_forced && $stable(
      req_cmd
  ) && $stable(
      req_rank
  ) && $stable(
      req_bank
  )) || power_moved_q || !rank_enable[req_rank_q]);

  a_gap_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_ack |=> !req_valid ##1 !req_valid);

  // request contents
  a_known_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_cmd inside {CMD_REFAB, CMD_REFPB, CMD_MRR, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX});

  a_refresh_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (per_bank ? ((req_cmd != CMD_REFAB) || req_forced) : (req_cmd != CMD_REFPB)));

  a_poll_behind_owed_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && (req_cmd == CMD_MRR) && !req_forced |-> $past(
      cand_owed
  ) == '0);

  a_switch_ok_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) switch_ok && limits_steady |-> !any_near_limit);

  a_active_rank :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> two_ranks || (req_rank == '0));

  a_self_refresh_exit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && rank_sr[req_rank] && sr_q[req_rank] |-> req_cmd == CMD_SRX);

  a_power_down_exit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && rank_pd[req_rank] && pd_q[req_rank] |-> req_cmd == CMD_PDX);

  a_hp_bank_spared :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_forced && (req_cmd == CMD_REFPB)
    |-> !bank_hp_q[req_rank][req_bank]);

  // room ran out for the requested rank: past 8, at 8 with no room before the next expiry,
  // or with two ranks a lead too short for both ranks' REFpbs
  assign row_room_out = (debt_q[req_rank] > DEBT_DEVICE)
                     || ((debt_q[req_rank] == DEBT_DEVICE) && !pb_room_q[req_rank])
                     || (two_ranks && !pair_room_q[req_rank]);

  // a new forced REFpb closes no row that a high-priority read opened while there is room,
  // unless a switch waits
  a_hp_row_spared :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_forced && (req_cmd == CMD_REFPB) && !req_kept && !switch_wait_q
    && hp_row_q[req_rank][req_bank]
    |-> row_room_out);

  // a held forced REFpb is dropped within two cycles of a high-priority ACT to its bank
  a_hp_row_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_forced && (req_cmd == CMD_REFPB) && req_kept && !switch_wait_q
    && hp_row_q[req_rank][req_bank] && hp_row_qq[req_rank][req_bank]
    |-> row_room_out);

  a_debt_paid_before_sre :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && (req_cmd == CMD_SRE) |-> debt_q[req_rank] <= 0);

  // rank state
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    // a row opened while its REFpb was forced early is not kept from it
    a_hp_row_kept_fits :
    assert property (@(posedge clk) disable iff (!rst_n) (row_kept[r] & ~hp_row[r]) == '0);

    a_one_power_state :
    assert property (@(posedge clk) disable iff (!rst_n) !(rank_pd[r] && rank_sr[r]));

    a_debt_range :
    assert property (@(posedge clk) disable iff (!rst_n) (debt[r] - $signed(
        DEBT_W'(exit_owed[r])
    ) <= DEBT_TOP) && (debt[r] >= -$signed(
        DEBT_W'(pullin_limit)
    )) || $changed(
        pullin_limit
    ));

    a_exit_owed_in_debt :
    assert property (@(posedge clk) disable iff (!rst_n)
      (exit_owed[r] != '0) |-> (debt[r] >= $signed(
        DEBT_W'(exit_owed[r])
    )));

    a_exit_owed_range :
    assert property (@(posedge clk) disable iff (!rst_n) exit_owed[r] <= 4'(NUM_BANKS));

    c_forced_refresh :
    cover property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ack && req_forced && (req_rank == RANK_W'(r))
      && (req_cmd inside {CMD_REFAB, CMD_REFPB}));

    c_full_credit :
    cover property (@(posedge clk) disable iff (!rst_n)
      (pullin_limit != '0) && (debt[r] == -$signed(
        DEBT_W'(pullin_limit)
    )));

    c_self_refresh :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(rank_sr[r]));

    c_power_down :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(rank_pd[r]));
  end

  a_overdue_past_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ev_overdue |-> any_past_limit);

  c_poll :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && req_ack && (req_cmd == CMD_MRR));

endmodule

bind fly_refresh fly_refresh_chk #(
    .DEBT_W(DEBT_W)
) u_refresh_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .two_ranks     (cfg.cfg.two_ranks),
    .per_bank      (cfg.cfg.ref_per_bank),
    .postpone_limit(postpone_limit),
    .pullin_limit  (cfg.cfg.pullin_max),
    .req_valid     (refr.req_valid),
    .req_cmd       (refr.req_cmd),
    .req_rank      (refr.req_rank),
    .rank_enable   (rank_enable),
    .cand_owed     (cand_owed),
    .cand_forced   (cand_valid & cand_forced),
    .switch_ok     (status.switch_ok),
    .req_bank      (refr.req_bank),
    .req_forced    (refr.req_forced),
    .req_ack       (refr.req_ack),
    .rank_pd       (rank_pd),
    .rank_sr       (rank_sr),
    .bank_hp       (refr.bank_hp),
    .cmd_valid     (refr.cmd_valid),
    .cmd           (refr.cmd.cmd),
    .cmd_cs        (refr.cmd.cs),
    .cmd_bank      (refr.cmd.bank),
    .switch_wait   (status.switch_wait),
    .pb_room       (rank_pb_room),
    .pair_room     (rank_pair_room),
    .row_early     (rank_row_early),
    .row_kept      (row_kept),
    .debt          (rank_debt),
    .exit_owed     (rank_exit_owed),
    .ev_overdue    (status.ev_overdue)
);
