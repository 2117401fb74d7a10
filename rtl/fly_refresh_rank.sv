module fly_refresh_rank
  import fly_pkg::*;
#(
    parameter  int DEBT_W     = 6,
    parameter  int DEBT_MAX   = 15,
    parameter  int INTERVAL_W = 17,
    parameter  int IDLE_W     = 20,
    parameter  int WINDOW_W   = 11,
    parameter  int DEVICE_MAX = 8,
    localparam int LIMIT_W    = 4,
    localparam int REFI_W     = 16,
    localparam int PD_IDLE_W  = 10,
    localparam int SCALE_W    = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        enable,
    input  logic                        per_bank,
    input  logic                        two_ranks,
    input  logic        [  LIMIT_W-1:0] postpone_limit,
    input  logic        [  LIMIT_W-1:0] pullin_limit,
    input  logic        [   REFI_W-1:0] refresh_interval,
    input  logic        [   IDLE_W-1:0] poll_interval,
    input  logic        [PD_IDLE_W-1:0] pd_idle,
    input  logic        [   IDLE_W-1:0] sr_idle,
    input  logic                        sr_req,
    input  logic        [ WINDOW_W-1:0] switch_window,
    input  logic                        switch_wait,
    input  logic        [ WINDOW_W-1:0] refab_window,
    input  logic        [ WINDOW_W-1:0] pb_window,
    input  logic        [ WINDOW_W-1:0] row_window,
    input  logic                        interval_end,
    input  logic                        seen_refab,
    input  logic                        seen_refpb,
    input  logic                        seen_act,
    input  logic                        seen_pre,
    input  logic                        seen_preab,
    input  logic        [   BANK_W-1:0] seen_bank,
    input  logic                        seen_pde,
    input  logic                        seen_pdx,
    input  logic                        seen_sre,
    input  logic                        seen_srx,
    input  logic                        mr4_valid,
    input  logic        [  SCALE_W-1:0] mr4_scale,
    input  logic                        mr4_derate,
    input  logic                        poll_ack,
    input  logic                        rank_pending,
    input  logic        [NUM_BANKS-1:0] bank_pending,
    input  logic        [NUM_BANKS-1:0] bank_hp,
    output logic                        cand_valid,
    output cmd_e                        cand_cmd,
    output logic        [   BANK_W-1:0] cand_bank,
    output logic                        cand_forced,
    output logic                        cand_owed,
    output logic        [NUM_BANKS-1:0] row_kept,
    output logic                        poll_pending,
    output logic                        switch_ready,
    output logic signed [   DEBT_W-1:0] debt,
    output logic        [  LIMIT_W-1:0] exit_owed,
    output logic                        pb_room,
    output logic                        pair_room,
    output logic        [NUM_BANKS-1:0] row_early,
    output logic                        in_pd,
    output logic                        in_sr,
    output logic                        derate,
    output logic                        ev_overdue
);

  localparam logic [SCALE_W-1:0] SCALE_QUARTER = SCALE_W'(0);
  localparam logic [SCALE_W-1:0] SCALE_HALF = SCALE_W'(1);
  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(2);
  localparam logic [SCALE_W-1:0] SCALE_TWO = SCALE_W'(3);
  localparam logic signed [DEBT_W-1:0] ROUND_UNITS = DEBT_W'(NUM_BANKS);
  localparam logic signed [DEBT_W-1:0] DEBT_TOP = DEBT_W'(DEBT_MAX);
  localparam logic signed [DEBT_W-1:0] DEBT_DEVICE = DEBT_W'(DEVICE_MAX);
  localparam logic [LIMIT_W-1:0] EXIT_ROUND = LIMIT_W'(NUM_BANKS);
  localparam logic [LIMIT_W-1:0] EXIT_ONE = LIMIT_W'(1);
  localparam int MULT_W = INTERVAL_W + 3;
  localparam int REACH_MAX = 8;
  localparam int LEAD_SLACK = 24;
  localparam int HOLD_SLACK = 4;

  logic signed [    DEBT_W-1:0] debt_q;
  logic signed [    DEBT_W-1:0] debt_next;
  logic signed [    DEBT_W-1:0] debt_sum;
  logic signed [    DEBT_W-1:0] debt_floor;
  logic signed [    DEBT_W-1:0] debt_limit;
  logic signed [    DEBT_W-1:0] debt_top;
  logic signed [    DEBT_W-1:0] debt_late;
  logic        [   LIMIT_W-1:0] exit_owed_q;
  logic        [   LIMIT_W-1:0] exit_owed_next;
  logic        [   SCALE_W-1:0] scale_q;
  logic                         derate_q;
  logic        [INTERVAL_W-1:0] interval_scaled;
  logic        [INTERVAL_W-1:0] interval_q;
  logic        [INTERVAL_W-1:0] timer_q;
  logic                         timer_run;
  logic                         timer_expire;
  logic                         overdue_q;
  logic        [ NUM_BANKS-1:0] round_done_q;
  logic        [ NUM_BANKS-1:0] round_next;
  logic        [    IDLE_W-1:0] poll_timer_q;
  logic                         poll_on;
  logic                         poll_tick;
  logic                         poll_due_q;
  logic                         poll_late_q;
  logic                         poll_first_q;
  logic        [    IDLE_W-1:0] idle_q;
  logic                         pd_due_q;
  logic                         sr_due_q;
  logic                         pd_q;
  logic                         sr_q;

  // rate scaling of the interval
  always_comb begin
    unique case (scale_q)
      SCALE_QUARTER: interval_scaled = INTERVAL_W'(refresh_interval >> 2);
      SCALE_HALF: interval_scaled = INTERVAL_W'(refresh_interval >> 1);
      SCALE_ONE: interval_scaled = INTERVAL_W'(refresh_interval);
      SCALE_TWO: interval_scaled = {refresh_interval, 1'b0};
      default: interval_scaled = INTERVAL_W'(refresh_interval);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_q <= '0;
    end else begin
      interval_q <= interval_scaled;
    end
  end

  // mr4 rate and derating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q  <= SCALE_ONE;
      derate_q <= 1'b0;
    end else if (!enable) begin
      scale_q  <= SCALE_ONE;
      derate_q <= 1'b0;
    end else if (mr4_valid) begin
      scale_q  <= mr4_scale;
      derate_q <= mr4_derate;
    end
  end

  // power state from the commands on the channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pd_q <= 1'b0;
      sr_q <= 1'b0;
    end else begin
      if (seen_pde) begin
        pd_q <= 1'b1;
      end else if (seen_pdx) begin
        pd_q <= 1'b0;
      end
      if (seen_sre) begin
        sr_q <= 1'b1;
      end else if (seen_srx) begin
        sr_q <= 1'b0;
      end
    end
  end

  // interval timer, stopped in self-refresh
  // A reload takes the interval of this cycle, not interval_q, because the timing bank
  // changes in the cycle that ends the interval at a set-point change. The count is cut
  // to the new interval as soon as a hotter rate shortens it.
  assign timer_run    = enable && !sr_q && !seen_srx;
  assign timer_expire = timer_run && ((timer_q <= INTERVAL_W'(1)) || interval_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (!enable || seen_srx) begin
      timer_q <= interval_scaled;
    end else if (timer_run) begin
      if ((timer_q <= INTERVAL_W'(1)) || interval_end) begin
        timer_q <= interval_scaled;
      end else if (timer_q > interval_scaled) begin
        timer_q <= interval_scaled;
      end else begin
        timer_q <= timer_q - INTERVAL_W'(1);
      end
    end
  end

  // first half of the interval
  logic early_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_q <= 1'b0;
    end else begin
      early_q <= timer_expire || (timer_q > (interval_q >> 1));
    end
  end

  // room before the next expiry for a forced REFpb to close a row and issue
  logic pb_room_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pb_room_q <= 1'b0;
    end else if (timer_expire) begin
      pb_room_q <= (interval_scaled > INTERVAL_W'(pb_window));
    end else begin
      pb_room_q <= (timer_q > INTERVAL_W'(pb_window) + INTERVAL_W'(1));
    end
  end

  // hold window after a refab
  logic [WINDOW_W-1:0] refab_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refab_hold_q <= '0;
    end else if (!enable) begin
      refab_hold_q <= '0;
    end else if (seen_refab) begin
      refab_hold_q <= refab_window;
    end else if (refab_hold_q != '0) begin
      refab_hold_q <= refab_hold_q - WINDOW_W'(1);
    end
  end

  // refresh owed from a self-refresh exit
  // These units are paid first and stay out of the overdue count, because the device
  // left self-refresh fully refreshed. An expiry within tXSR would otherwise be overdue.
  always_comb begin
    exit_owed_next = exit_owed_q;
    if (seen_refab) begin
      exit_owed_next = '0;
    end else if (seen_refpb && (exit_owed_q != '0)) begin
      exit_owed_next = exit_owed_q - LIMIT_W'(1);
    end

    if (!enable) begin
      exit_owed_next = '0;
    end else if (seen_srx) begin
      exit_owed_next = per_bank ? EXIT_ROUND : EXIT_ONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exit_owed_q <= '0;
    end else begin
      exit_owed_q <= exit_owed_next;
    end
  end

  // debt
  assign debt_limit = DEBT_W'(postpone_limit);
  assign debt_floor = -DEBT_W'(pullin_limit);
  assign debt_top   = DEBT_TOP + DEBT_W'(exit_owed_next);
  assign debt_late  = debt_next - DEBT_W'(exit_owed_next);

  always_comb begin
    debt_sum = debt_q + (timer_expire ? DEBT_W'(1) : DEBT_W'(0));
    if (seen_refpb || (seen_refab && !per_bank)) begin
      debt_sum = debt_sum - DEBT_W'(1);
    end else if (seen_refab) begin
      // a full round in per-bank mode pays debt but earns no credit
      if (debt_sum > ROUND_UNITS) begin
        debt_sum = debt_sum - ROUND_UNITS;
      end else if (debt_sum > DEBT_W'(0)) begin
        debt_sum = '0;
      end
    end

    if (!enable) begin
      debt_next = '0;
    end else if (seen_srx) begin
      debt_next = per_bank ? ROUND_UNITS : DEBT_W'(1);
    end else if (debt_sum > debt_top) begin
      debt_next = debt_top;
    end else if (debt_sum < debt_floor) begin
      debt_next = debt_floor;
    end else begin
      debt_next = debt_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      debt_q    <= '0;
      overdue_q <= 1'b0;
    end else begin
      debt_q    <= debt_next;
      overdue_q <= timer_expire && (debt_late > debt_limit);
    end
  end

  // switch threshold
  // The expiries that fit into the switch window are counted by comparing the window
  // with one to eight intervals, over three registered stages. The channel holds its
  // readiness low while a new rate works through them.
  logic        [    MULT_W-1:0] times3_q;
  logic        [    MULT_W-1:0] times5_q;
  logic        [    MULT_W-1:0] times6_q;
  logic        [    MULT_W-1:0] times7_q;
  logic        [ REACH_MAX-1:0] reach;
  logic        [ REACH_MAX-1:0] reach_q;
  logic signed [    DEBT_W-1:0] expiries;
  logic signed [    DEBT_W-1:0] threshold;
  logic signed [    DEBT_W-1:0] threshold_q;
  logic signed [    DEBT_W-1:0] target_q;
  logic        [    MULT_W-1:0] times1;
  logic        [    MULT_W-1:0] times2;
  logic        [    MULT_W-1:0] times4;
  logic        [    MULT_W-1:0] times8;

  assign times1 = MULT_W'(interval_q);
  assign times2 = times1 << 1;
  assign times4 = times1 << 2;
  assign times8 = times1 << 3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      times3_q <= '0;
      times5_q <= '0;
      times6_q <= '0;
      times7_q <= '0;
    end else begin
      times3_q <= times2 + times1;
      times5_q <= times4 + times1;
      times6_q <= times4 + times2;
      times7_q <= times8 - times1;
    end
  end

  assign reach[0] = times1 >= MULT_W'(switch_window);
  assign reach[1] = times2 >= MULT_W'(switch_window);
  assign reach[2] = times3_q >= MULT_W'(switch_window);
  assign reach[3] = times4 >= MULT_W'(switch_window);
  assign reach[4] = times5_q >= MULT_W'(switch_window);
  assign reach[5] = times6_q >= MULT_W'(switch_window);
  assign reach[6] = times7_q >= MULT_W'(switch_window);
  assign reach[7] = times8 >= MULT_W'(switch_window);

  always_comb begin
    expiries = DEBT_W'(REACH_MAX + 1);
    for (int k = REACH_MAX - 1; k >= 0; k--) begin
      if (reach_q[k]) begin
        expiries = DEBT_W'(k + 1);
      end
    end
    threshold = debt_limit - DEBT_W'(1) - expiries;
    if (threshold < debt_floor) begin
      threshold = debt_floor;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reach_q     <= '0;
      threshold_q <= '0;
      target_q    <= '0;
    end else begin
      reach_q     <= reach;
      threshold_q <= threshold;
      target_q    <= (threshold > debt_floor) ? threshold - DEBT_W'(1) : debt_floor;
    end
  end

  assign switch_ready = !enable || sr_q || (debt_q <= threshold_q);

  // lead to the forcing point
  // A REFpb of a rank with only busy banks left is forced at the latest at a debt of 8 with no
  // room left before the next expiry. The lead, the timer plus one interval for each unit of
  // debt below 8, is short when it does not cover the row window, that room and the time the
  // early REFpb takes to reach the scheduler, and low when it does not cover the first two.
  // Two stages.
  logic [MULT_W:0] lead_q;
  logic [MULT_W:0] lead_need_q;
  logic            lead_short_q;
  logic [MULT_W:0] hold_need_q;
  logic            lead_low_q;

  always_ff @(posedge clk) begin
    logic [MULT_W-1:0] ahead;
    case (DEBT_DEVICE - debt_q)
      DEBT_W'(1): ahead = times1;
      DEBT_W'(2): ahead = times2;
      DEBT_W'(3): ahead = times3_q;
      DEBT_W'(4): ahead = times4;
      DEBT_W'(5): ahead = times5_q;
      DEBT_W'(6): ahead = times6_q;
      DEBT_W'(7): ahead = times7_q;
      default: ahead = '0;
    endcase
    if (!rst_n) begin
      lead_q       <= '0;
      lead_need_q  <= '0;
      lead_short_q <= 1'b1;
      hold_need_q  <= '0;
      lead_low_q   <= 1'b1;
    end else begin
      lead_q       <= (debt_q <= DEBT_W'(0)) ? '1 : (MULT_W + 1)'(timer_q) + (MULT_W + 1)'(ahead);
      lead_need_q  <= (MULT_W + 1)'(row_window) + (MULT_W + 1)'(pb_window) + (MULT_W + 1)'(LEAD_SLACK);
      lead_short_q <= (lead_q < lead_need_q);
      hold_need_q  <= (MULT_W + 1)'(row_window) + (MULT_W + 1)'(pb_window) + (MULT_W + 1)'(HOLD_SLACK);
      lead_low_q   <= (lead_q < hold_need_q);
    end
  end

  // per-bank round
  always_comb begin
    round_next = round_done_q;
    if (seen_refpb) begin
      round_next[seen_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_done_q <= '0;
    end else if (!enable || seen_srx || seen_refab || (&round_next)) begin
      round_done_q <= '0;
    end else begin
      round_done_q <= round_next;
    end
  end

  // rows held for high-priority reads
  // A row is held when a high-priority read opens it, or when a read starts to count as queued
  // on a bank whose row is open, as after best-effort hits or an ACT that reached the bus
  // before the request showed here. A row opened or found at a low lead while the rank forces
  // the REFpb of its bank early is not held, so that the REFpb closes it at once, beside the
  // refresh that the other channel makes before its ACT.
  logic [NUM_BANKS-1:0] hp_row_q;
  logic [NUM_BANKS-1:0] hp_row_next;
  logic [NUM_BANKS-1:0] hp_found;
  logic [NUM_BANKS-1:0] bank_open_q;
  logic [NUM_BANKS-1:0] bank_hp_q;
  logic [NUM_BANKS-1:0] seen_bank_onehot;
  logic [NUM_BANKS-1:0] early_bank;

  assign seen_bank_onehot = NUM_BANKS'(1) << seen_bank;
  assign hp_found         = bank_hp & ~bank_hp_q & bank_open_q & ~early_bank;

  always_comb begin
    hp_row_next = (hp_row_q | hp_found) & bank_hp;
    if (!enable || seen_preab) begin
      hp_row_next = '0;
    end else if (seen_pre) begin
      hp_row_next = hp_row_next & ~seen_bank_onehot;
    end else if (seen_act && !early_bank[seen_bank]) begin
      hp_row_next = hp_row_next | (seen_bank_onehot & bank_hp);
    end else if (seen_act) begin
      hp_row_next = hp_row_next & ~seen_bank_onehot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hp_row_q    <= '0;
      bank_open_q <= '0;
      bank_hp_q   <= '0;
    end else begin
      hp_row_q  <= hp_row_next;
      bank_hp_q <= bank_hp;
      if (seen_preab) begin
        bank_open_q <= '0;
      end else if (seen_pre) begin
        bank_open_q <= bank_open_q & ~seen_bank_onehot;
      end else if (seen_act) begin
        bank_open_q <= bank_open_q | seen_bank_onehot;
      end
    end
  end

  // room for the other rank's forced REFpb
  // The arbiter passes forced requests one at a time, so with two ranks a forced REFpb can wait
  // for the other rank's before it reaches the scheduler. A held row is therefore kept only while
  // the lead covers two windows of a forced REFpb. The two cycles added make up for the lead
  // being a cycle old and this flag one more.
  logic [MULT_W:0] pair_need_q;
  logic            pair_room_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_need_q <= '0;
      pair_room_q <= 1'b0;
    end else begin
      pair_need_q <= ((MULT_W + 1)'(pb_window) << 1) + (MULT_W + 1)'(2);
      pair_room_q <= (lead_q > pair_need_q);
    end
  end

  // mr4 polling
  assign poll_on   = (poll_interval != '0);
  assign poll_tick = enable && poll_on && !sr_q && (poll_timer_q <= IDLE_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poll_timer_q <= '0;
    end else if (!enable || !poll_on || sr_q || seen_srx) begin
      poll_timer_q <= poll_interval;
    end else if ((poll_timer_q <= IDLE_W'(1)) || (poll_timer_q > poll_interval)) begin
      poll_timer_q <= poll_interval;
    end else begin
      poll_timer_q <= poll_timer_q - IDLE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poll_due_q   <= 1'b0;
      poll_late_q  <= 1'b0;
      poll_first_q <= 1'b0;
    end else if (!enable || !poll_on) begin
      poll_due_q   <= 1'b0;
      poll_late_q  <= 1'b0;
      poll_first_q <= 1'b0;
    end else if (poll_ack) begin
      poll_due_q   <= 1'b0;
      poll_late_q  <= 1'b0;
      poll_first_q <= 1'b0;
    end else begin
      if (poll_tick) begin
        poll_due_q <= 1'b1;
      end
      if (poll_tick && poll_due_q) begin
        poll_late_q <= 1'b1;
      end
      if (seen_srx) begin
        poll_first_q <= 1'b1;
      end
    end
  end

  // idle time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (!enable || rank_pending || seen_srx) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + IDLE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pd_due_q <= 1'b0;
      sr_due_q <= 1'b0;
    end else begin
      pd_due_q <= (pd_idle != '0) && (idle_q >= IDLE_W'(pd_idle));
      sr_due_q <= (sr_idle != '0) && (idle_q >= sr_idle);
    end
  end

  // candidate request
  logic                 rank_idle;
  logic                 want_sr;
  logic                 debt_owed;
  logic                 debt_forced;
  logic                 credit_open;
  logic                 wake_pd;
  logic                 leave_sr;
  logic [NUM_BANKS-1:0] banks_free;
  logic [NUM_BANKS-1:0] banks_quiet;
  logic [NUM_BANKS-1:0] banks_open;
  logic [NUM_BANKS-1:0] banks_spare;
  logic [NUM_BANKS-1:0] banks_forced;
  logic [   BANK_W-1:0] bank_free_pick;
  logic [   BANK_W-1:0] bank_forced_pick;
  logic                 refresh_unforced;
  logic                 refresh_owed;
  logic                 switch_pay;
  logic                 hp_defer;
  logic                 hp_row_hold;
  logic                 row_hold_ok;
  logic                 pb_early;
  logic                 pde_first;
  logic                 forced_pb;

  assign rank_idle   = !rank_pending && !(|bank_hp);
  assign want_sr     = rank_idle && (sr_req || sr_due_q);
  assign debt_owed   = (debt_q > DEBT_W'(0));
  assign credit_open = (debt_q > debt_floor);
  assign switch_pay  = switch_wait && (debt_q > target_q);
  // An all-bank refresh that has just reached the limit waits in the first half of the
  // interval while the rank has a high-priority request, so that a queued read is not put
  // behind a REFab. The second half leaves time to refresh before the debt passes the limit.
  // Within the window after a REFab any forced refresh waits the same way, so that a read
  // meets one REFab at most. At the device's own postpone limit it waits only in the first half.
  assign hp_defer    = !per_bank && (|bank_hp)
                    && ((early_q && (debt_q == debt_limit))
                     || ((refab_hold_q != '0) && (debt_q < DEBT_DEVICE))
                     || ((refab_hold_q != '0) && early_q && (debt_q == DEBT_DEVICE)));
  // A forced REFpb that has only banks left whose row a high-priority read has opened
  // waits for one of them to be free, since closing the row would cost the read tRP,
  // tRFCpb and tRCD on top of its row cycle. At the device's own limit it waits only
  // while there is room to issue before the next expiry, and with two ranks only while the
  // lead leaves room for the other rank's REFpb as well.
  assign row_hold_ok = per_bank && !switch_pay && (!two_ranks || pair_room_q)
                    && ((debt_q < DEBT_DEVICE) || (pb_room_q && (debt_q == DEBT_DEVICE)));
  assign hp_row_hold = row_hold_ok && !(|banks_spare);
  assign row_kept    = row_hold_ok ? hp_row_q : '0;
  // With a high-priority request queued and only busy banks left, the REFpb is forced while
  // the lead is short, so that it goes before the read's ACT rather than closing its row.
  assign pb_early    = per_bank && (|bank_hp) && !(|banks_free) && lead_short_q;
  assign debt_forced = (debt_owed && ((debt_q >= debt_limit) || pb_early) && !hp_defer && !hp_row_hold)
                    || switch_pay;
  assign wake_pd     = rank_pending || debt_forced || poll_due_q || want_sr;
  // a switch waiting in per-bank mode pays up to eight units with one REFab
  assign forced_pb   = per_bank && !(switch_pay && debt_owed);
  // A software request holds self-refresh even with requests queued for the rank.
  assign leave_sr    = !sr_req && (rank_pending || !sr_due_q);

  assign banks_open  = ~round_done_q;
  assign banks_quiet = banks_open & ~bank_hp;
  assign banks_free  = banks_quiet & ~bank_pending;
  assign banks_spare = banks_open & ~hp_row_q;

  fly_refresh_pick #(
      .WIDTH(NUM_BANKS)
  ) u_pick_free (
      .request(banks_free),
      .index  (bank_free_pick)
  );

  always_comb begin
    if (|banks_free) begin
      banks_forced = banks_free;
    end else if (|banks_quiet) begin
      banks_forced = banks_quiet;
    end else if (|banks_spare) begin
      banks_forced = banks_spare;
    end else begin
      banks_forced = banks_open;
    end
  end

  fly_refresh_pick #(
      .WIDTH(NUM_BANKS)
  ) u_pick_forced (
      .request(banks_forced),
      .index  (bank_forced_pick)
  );

  assign early_bank = (debt_forced && pb_early && lead_low_q && !(|banks_quiet))
                    ? NUM_BANKS'(1) << bank_forced_pick : '0;

  // Per-bank mode refreshes an owed bank that has no queued request even while other
  // banks of the rank are busy, but not beside a high-priority read. Credit waits for
  // the whole rank to be idle, and an idle rank enters power-down before it takes credit.
  always_comb begin
    if (per_bank) begin
      refresh_unforced = ((debt_owed && (|banks_free) && !(|bank_hp))
                          || (rank_idle && credit_open));
    end else begin
      refresh_unforced = rank_idle && credit_open;
    end
  end

  // An owed refresh that may go now is offered ahead of an unforced poll. Power-down
  // entry keeps its place ahead of refresh that is not forced.
  assign pde_first    = pd_due_q && rank_idle && !want_sr;
  assign refresh_owed = debt_owed && !pde_first && (want_sr || refresh_unforced);

  always_comb begin
    cand_valid  = 1'b0;
    cand_cmd    = CMD_NOP;
    cand_bank   = '0;
    cand_forced = 1'b0;
    cand_owed   = 1'b0;
    if (!enable) begin
      cand_valid = 1'b0;
    end else if (sr_q) begin
      cand_valid  = leave_sr;
      cand_cmd    = CMD_SRX;
      cand_forced = 1'b1;
    end else if (pd_q) begin
      cand_valid  = wake_pd;
      cand_cmd    = CMD_PDX;
      cand_forced = 1'b1;
    end else if (poll_first_q) begin
      cand_valid  = 1'b1;
      cand_cmd    = CMD_MRR;
      cand_forced = 1'b1;
    end else if (debt_forced) begin
      cand_valid  = 1'b1;
      cand_cmd    = forced_pb ? CMD_REFPB : CMD_REFAB;
      cand_bank   = forced_pb ? bank_forced_pick : '0;
      cand_forced = 1'b1;
    end else if (poll_late_q) begin
      cand_valid  = 1'b1;
      cand_cmd    = CMD_MRR;
      cand_forced = 1'b1;
    end else if (refresh_owed) begin
      cand_valid = 1'b1;
      cand_cmd   = per_bank ? CMD_REFPB : CMD_REFAB;
      cand_bank  = per_bank ? bank_free_pick : '0;
      cand_owed  = 1'b1;
    end else if (poll_due_q) begin
      cand_valid = 1'b1;
      cand_cmd   = CMD_MRR;
    end else if (want_sr) begin
      cand_valid = 1'b1;
      cand_cmd   = CMD_SRE;
    end else if (pd_due_q && rank_idle) begin
      cand_valid = 1'b1;
      cand_cmd   = CMD_PDE;
    end else if (refresh_unforced) begin
      cand_valid = 1'b1;
      cand_cmd   = per_bank ? CMD_REFPB : CMD_REFAB;
      cand_bank  = per_bank ? bank_free_pick : '0;
    end
  end

  assign poll_pending = poll_due_q || poll_first_q;
  assign debt       = debt_q;
  assign exit_owed  = exit_owed_q;
  assign pb_room    = pb_room_q;
  assign pair_room  = pair_room_q;
  assign row_early  = early_bank;
  assign in_pd      = pd_q;
  assign in_sr      = sr_q;
  assign derate     = derate_q;
  assign ev_overdue = overdue_q;

endmodule
