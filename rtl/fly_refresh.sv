module fly_refresh
  import fly_pkg::*;
#(
    // the channel index keeps the instance list uniform with the scheduler and queue
    /* verilator lint_off UNUSEDPARAM */
    parameter int CH = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                 clk,
    input logic                 rst_n,
          fly_cfg_if.unit       cfg,
          fly_ref_if.refresh    refr,
          fly_mrr_if.sink       mrr,
          fly_status_if.refresh status
);

  localparam int DEBT_W = 6;
  localparam int DEBT_MAX = 15;
  localparam int LIMIT_W = 4;
  localparam int IDLE_W = 20;
  localparam int STATUS_DEBT_W = 4;
  localparam int REFI_W = 16;
  localparam int SCALE_W = 2;
  localparam int CODE_W = 3;
  localparam int DIE1_LSB = 8;
  localparam int UNIT_SHIFT = 4;
  localparam int WINDOW_W = 11;
  localparam logic [WINDOW_W-1:0] SWITCH_SLACK = WINDOW_W'(128);
  localparam logic [WINDOW_W-1:0] REFAB_SLACK = WINDOW_W'(16);
  localparam logic [WINDOW_W-1:0] REFPB_SLACK = WINDOW_W'(32);
  localparam logic [WINDOW_W-1:0] ROW_SLACK = WINDOW_W'(320);
  localparam int SETTLE_W = 3;
  localparam int FLIGHT_W = 3;
  localparam int DEVICE_POSTPONE = 8;
  localparam logic [LIMIT_W-1:0] POSTPONE_CAP = LIMIT_W'(DEVICE_POSTPONE);
  localparam logic signed [DEBT_W-1:0] STATUS_DEBT_TOP = DEBT_W'(7);
  localparam logic signed [DEBT_W-1:0] STATUS_DEBT_BOTTOM = -DEBT_W'(8);

  logic                                    started_q;
  logic        [NUM_RANKS-1:0]             rank_enable;
  logic        [  LIMIT_W-1:0]             postpone_limit;
  logic        [   REFI_W-1:0]             refresh_interval;
  logic        [   IDLE_W-1:0]             poll_interval;
  logic        [   IDLE_W-1:0]             sr_idle;

  logic                                    mr4_valid;
  logic        [   RANK_W-1:0]             mr4_rank;
  logic        [  SCALE_W-1:0]             mr4_scale;
  logic                                    mr4_derate;
  logic                                    mr4_overtemp;

  logic        [NUM_RANKS-1:0]             cand_valid;
  cmd_e        [NUM_RANKS-1:0]             cand_cmd;
  logic        [NUM_RANKS-1:0][BANK_W-1:0] cand_bank;
  logic        [NUM_RANKS-1:0]             cand_forced;
  logic        [NUM_RANKS-1:0]             cand_owed;
  logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] row_kept;
  logic        [NUM_RANKS-1:0]             poll_pending;
  logic        [NUM_RANKS-1:0]             rank_ready;
  logic        [ WINDOW_W-1:0]             switch_window;
  logic        [ WINDOW_W-1:0]             refab_window;
  logic        [ WINDOW_W-1:0]             row_close_q;
  logic        [ WINDOW_W-1:0]             pb_window;
  logic        [ WINDOW_W-1:0]             row_window;
  logic        [ SETTLE_W-1:0]             settle_q;
  logic                                    switch_ok_q;
  logic        [     SP_W-1:0]             active_sp_q;
  logic                                    sp_changed;
  logic signed [   DEBT_W-1:0]             rank_debt        [NUM_RANKS];
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  LIMIT_W-1:0]             rank_exit_owed   [NUM_RANKS];
  logic        [NUM_RANKS-1:0]             rank_pb_room;
  logic        [NUM_RANKS-1:0]             rank_pair_room;
  logic        [NUM_RANKS-1:0][NUM_BANKS-1:0] rank_row_early;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NUM_RANKS-1:0]             rank_pd;
  logic        [NUM_RANKS-1:0]             rank_sr;
  logic        [NUM_RANKS-1:0]             rank_derate;
  logic        [NUM_RANKS-1:0]             poll_asked_q;
  logic        [ FLIGHT_W-1:0]             poll_flight_q    [NUM_RANKS];
  logic        [NUM_RANKS-1:0]             poll_hold;
  logic        [NUM_RANKS-1:0]             rank_overdue;
  logic                                    overtemp_q;

  // Refresh, polling and power management start with the first traffic enable after
  // reset, so the initialization script owns an untrained device. Clearing the bit later
  // to reprogram the active timing bank does not stop refresh.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (cfg.cfg.traffic_en) begin
      started_q <= 1'b1;
    end
  end

  // A set-point change ends every running refresh interval at once, because a count in
  // cycles of the old clock cannot be carried into cycles of the new one. Cutting it to
  // the new interval instead would run late after a switch to a slower clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_sp_q <= '0;
    end else begin
      active_sp_q <= cfg.active_sp;
    end
  end

  assign sp_changed = (cfg.active_sp != active_sp_q);

  // settings
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_enable[r] = started_q && ((r == 0) || cfg.cfg.two_ranks);
    end
  end

  assign postpone_limit   = (cfg.cfg.postpone_max > POSTPONE_CAP) ? POSTPONE_CAP : cfg.cfg.postpone_max;
  assign refresh_interval = cfg.cfg.ref_per_bank ? cfg.tim.refi_pb : cfg.tim.refi;
  assign poll_interval = IDLE_W'(cfg.cfg.mr4_interval) << UNIT_SHIFT;
  assign sr_idle = IDLE_W'(cfg.cfg.sr_idle) << UNIT_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_window <= '0;
    end else if (cfg.tim.rfc_ab > cfg.tim.xsr) begin
      switch_window <= WINDOW_W'(cfg.tim.rfc_ab) + SWITCH_SLACK;
    end else begin
      switch_window <= WINDOW_W'(cfg.tim.xsr) + SWITCH_SLACK;
    end
  end

  // hold window after a refab, for the high-priority reads that waited on it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refab_window <= '0;
    end else begin
      refab_window <= WINDOW_W'(cfg.tim.rfc_ab) + WINDOW_W'(cfg.tim.rc) + REFAB_SLACK;
    end
  end

  // time a forced REFpb needs to close a row and issue, in two stages
  always_ff @(posedge clk) begin
    logic [WINDOW_W-1:0] ras_term;
    logic [WINDOW_W-1:0] write_term;
    logic [WINDOW_W-1:0] longest;
    ras_term   = WINDOW_W'(cfg.tim.ras) + WINDOW_W'(cfg.tim.d_ras);
    write_term = WINDOW_W'(cfg.tim.rcd) + WINDOW_W'(cfg.tim.d_rcd) + WINDOW_W'(cfg.tim.wtp);
    longest    = (ras_term > write_term) ? ras_term : write_term;
    if (!rst_n) begin
      row_close_q <= '0;
      pb_window   <= '0;
    end else begin
      row_close_q <= (longest > WINDOW_W'(cfg.tim.pbr2pbr)) ? longest : WINDOW_W'(cfg.tim.pbr2pbr);
      pb_window   <= row_close_q + WINDOW_W'(cfg.tim.rp_pb) + WINDOW_W'(cfg.tim.d_rp) + REFPB_SLACK;
    end
  end

  // longest a high-priority read within its bound keeps a row: 256 beats, a row cycle,
  // a REFpb and its overheads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_window <= '0;
    end else begin
      row_window <= WINDOW_W'(cfg.tim.rc) + WINDOW_W'(cfg.tim.rfc_pb) + ROW_SLACK;
    end
  end

  // mr4 results
  fly_refresh_mr4 u_mr4 (
      .clk            (clk),
      .rst_n          (rst_n),
      .byte_mode      (cfg.cfg.byte_mode),
      .table_entry    (cfg.cfg.mr4_table),
      .mrr_valid      (mrr.valid),
      .mrr_dst        (mrr.dst),
      .mrr_rank       (mrr.rank),
      .code_low       (mrr.data[CODE_W-1:0]),
      .code_high      (mrr.data[DIE1_LSB+:CODE_W]),
      .update_valid   (mr4_valid),
      .update_rank    (mr4_rank),
      .update_scale   (mr4_scale),
      .update_derate  (mr4_derate),
      .update_overtemp(mr4_overtemp)
  );

  // ranks
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic hit;
    logic poll_ack;
    logic poll_asked;
    logic poll_result;

    assign hit = refr.cmd_valid && refr.cmd.cs[r];
    assign poll_ack = refr.req_ack && refr.req_valid && (refr.req_cmd == CMD_MRR)
                      && (refr.req_rank == RANK_W'(r));
    assign poll_asked = refr.req_valid && (refr.req_cmd == CMD_MRR)
                        && (refr.req_rank == RANK_W'(r));

    assign poll_result = mr4_valid && (mr4_rank == RANK_W'(r));

    // The device may report a hotter code than the last one, and the scheduler
    // cannot know it until the data is back. Derating is held on from the first poll
    // request until the results of all polls in flight have been taken, also while an
    // unforced request gives way to a refresh, so that derating turns on once per poll.
    // A short poll interval can put a second poll in flight before the first returns.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        poll_asked_q[r]  <= 1'b0;
        poll_flight_q[r] <= '0;
      end else begin
        if (!rank_enable[r] || poll_ack || !poll_pending[r]) begin
          poll_asked_q[r] <= 1'b0;
        end else if (poll_asked) begin
          poll_asked_q[r] <= 1'b1;
        end

        if (!rank_enable[r]) begin
          poll_flight_q[r] <= '0;
        end else if (poll_ack && !poll_result && (poll_flight_q[r] != '1)) begin
          poll_flight_q[r] <= poll_flight_q[r] + FLIGHT_W'(1);
        end else if (poll_result && !poll_ack && (poll_flight_q[r] != '0)) begin
          poll_flight_q[r] <= poll_flight_q[r] - FLIGHT_W'(1);
        end
      end
    end

    assign poll_hold[r] = poll_asked || poll_asked_q[r] || (poll_flight_q[r] != '0);

    fly_refresh_rank #(
        .DEBT_W    (DEBT_W),
        .DEBT_MAX  (DEBT_MAX),
        .IDLE_W    (IDLE_W),
        .DEVICE_MAX(DEVICE_POSTPONE)
    ) u_rank (
        .clk             (clk),
        .rst_n           (rst_n),
        .enable          (rank_enable[r]),
        .per_bank        (cfg.cfg.ref_per_bank),
        .two_ranks       (cfg.cfg.two_ranks),
        .postpone_limit  (postpone_limit),
        .pullin_limit    (cfg.cfg.pullin_max),
        .refresh_interval(refresh_interval),
        .poll_interval   (poll_interval),
        .pd_idle         (cfg.cfg.pd_idle),
        .sr_idle         (sr_idle),
        .sr_req          (cfg.cfg.sr_req[r]),
        .switch_window   (switch_window),
        .switch_wait     (status.switch_wait),
        .refab_window    (refab_window),
        .pb_window       (pb_window),
        .row_window      (row_window),
        .interval_end    (sp_changed),
        .seen_refab      (hit && (refr.cmd.cmd == CMD_REFAB)),
        .seen_refpb      (hit && (refr.cmd.cmd == CMD_REFPB)),
        .seen_act        (hit && (refr.cmd.cmd == CMD_ACT)),
        .seen_pre        (hit && (refr.cmd.cmd == CMD_PRE)),
        .seen_preab      (hit && (refr.cmd.cmd == CMD_PREAB)),
        .seen_bank       (refr.cmd.bank),
        .seen_pde        (hit && (refr.cmd.cmd == CMD_PDE)),
        .seen_pdx        (hit && (refr.cmd.cmd == CMD_PDX)),
        .seen_sre        (hit && (refr.cmd.cmd == CMD_SRE)),
        .seen_srx        (hit && (refr.cmd.cmd == CMD_SRX)),
        .mr4_valid       (mr4_valid && (mr4_rank == RANK_W'(r))),
        .mr4_scale       (mr4_scale),
        .mr4_derate      (mr4_derate),
        .poll_ack        (poll_ack),
        .rank_pending    (refr.rank_pending[r]),
        .bank_pending    (refr.bank_pending[r]),
        .bank_hp         (refr.bank_hp[r]),
        .cand_valid      (cand_valid[r]),
        .cand_cmd        (cand_cmd[r]),
        .cand_bank       (cand_bank[r]),
        .cand_forced     (cand_forced[r]),
        .cand_owed       (cand_owed[r]),
        .row_kept        (row_kept[r]),
        .poll_pending    (poll_pending[r]),
        .switch_ready    (rank_ready[r]),
        .debt            (rank_debt[r]),
        .exit_owed       (rank_exit_owed[r]),
        .pb_room         (rank_pb_room[r]),
        .pair_room       (rank_pair_room[r]),
        .row_early       (rank_row_early[r]),
        .in_pd           (rank_pd[r]),
        .in_sr           (rank_sr[r]),
        .derate          (rank_derate[r]),
        .ev_overdue      (rank_overdue[r])
    );
  end

  // request to the scheduler
  fly_refresh_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .cand_valid (cand_valid),
      .cand_cmd   (cand_cmd),
      .cand_bank  (cand_bank),
      .cand_forced(cand_forced),
      .cand_owed  (cand_owed),
      .row_kept   (row_kept),
      .in_pd      (rank_pd),
      .in_sr      (rank_sr),
      .rank_enable(rank_enable),
      .req_ack    (refr.req_ack),
      .req_valid  (refr.req_valid),
      .req_cmd    (refr.req_cmd),
      .req_rank   (refr.req_rank),
      .req_bank   (refr.req_bank),
      .req_forced (refr.req_forced)
  );

  // the broadcast carries every command field, the ranks need only code, ranks and bank
  logic unused_cmd_fields;
  assign unused_cmd_fields = ^{refr.cmd.row, refr.cmd.col, refr.cmd.ma, refr.cmd.op};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overtemp_q <= 1'b0;
    end else begin
      overtemp_q <= mr4_overtemp;
    end
  end

  // switch readiness, held low while a new rate reaches the thresholds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q    <= '1;
      switch_ok_q <= 1'b0;
    end else begin
      if (mr4_valid) begin
        settle_q <= '1;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end
      switch_ok_q <= (&rank_ready) && (settle_q == '0) && !mr4_valid;
    end
  end

  // debt shows as a signed 4-bit value, saturated at both ends
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rank_debt[r] > STATUS_DEBT_TOP) begin
        status.debt[r] = STATUS_DEBT_TOP[STATUS_DEBT_W-1:0];
      end else if (rank_debt[r] < STATUS_DEBT_BOTTOM) begin
        status.debt[r] = STATUS_DEBT_BOTTOM[STATUS_DEBT_W-1:0];
      end else begin
        status.debt[r] = rank_debt[r][STATUS_DEBT_W-1:0];
      end
    end
  end

  // power state, derating and status
  assign refr.rank_pd       = rank_pd & rank_enable;
  assign refr.rank_sr       = rank_sr & rank_enable;
  assign refr.derate        = |((rank_derate | poll_hold) & rank_enable);
  assign status.derate      = |(rank_derate & rank_enable);
  assign status.pd          = rank_pd & rank_enable;
  assign status.sr          = rank_sr & rank_enable;
  assign status.ev_overtemp = overtemp_q;
  assign status.ev_overdue  = |rank_overdue;
  assign status.switch_ok   = switch_ok_q;

endmodule
