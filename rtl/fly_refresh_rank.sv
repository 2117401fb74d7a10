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
    input  logic                        interval_end,
    input  logic                        seen_refab,
    input  logic                        seen_refpb,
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
    output logic                        poll_pending,
    output logic                        switch_ready,
    output logic signed [   DEBT_W-1:0] debt,
    output logic        [  LIMIT_W-1:0] exit_owed,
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
  logic [NUM_BANKS-1:0] banks_forced;
  logic [   BANK_W-1:0] bank_free_pick;
  logic [   BANK_W-1:0] bank_forced_pick;
  logic                 refresh_unforced;
  logic                 refresh_owed;
  logic                 switch_pay;
  logic                 hp_defer;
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
  assign debt_forced = (debt_owed && (debt_q >= debt_limit) && !hp_defer) || switch_pay;
  assign wake_pd     = rank_pending || debt_forced || poll_due_q || want_sr;
  // a switch waiting in per-bank mode pays up to eight units with one REFab
  assign forced_pb   = per_bank && !(switch_pay && debt_owed);
  // A software request holds self-refresh even with requests queued for the rank.
  assign leave_sr    = !sr_req && (rank_pending || !sr_due_q);

  assign banks_open  = ~round_done_q;
  assign banks_quiet = banks_open & ~bank_hp;
  assign banks_free  = banks_quiet & ~bank_pending;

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
  assign in_pd      = pd_q;
  assign in_sr      = sr_q;
  assign derate     = derate_q;
  assign ev_overdue = overdue_q;

endmodule
