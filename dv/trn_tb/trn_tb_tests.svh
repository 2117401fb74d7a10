  int withdraw_points[$] = '{0, 2, 10, 25, 40, 60, 80};

  // sweeps wide enough for every eye and edge of the channel model, narrow enough to run quickly
  task automatic mission_cfg();
    cfg.def_ca = 128;
    cfg.def_cs = 128;
    cfg.def_gate = 100;
    cfg.def_rd_dqs = 0;
    cfg.def_dq = 125;
    cfg.def_wr_dqs = 64;
    cfg.sweep[STEP_CBT] = '{code_start: 60, code_end: 200, code_step: 1, vref_en: 1, vref_start: 30,
                            vref_end: 90, vref_step: 20, repeats: 1, min_width: 8, edge_zeros: 4,
                            edge_offset: 0};
    cfg.sweep[STEP_WL] = '{code_start: 0, code_end: 255, code_step: 1, vref_en: 0, vref_start: 0,
                           vref_end: 0, vref_step: 1, repeats: 1, min_width: 8, edge_zeros: 4,
                           edge_offset: 0};
    cfg.sweep[STEP_GATE] = '{code_start: 0, code_end: 200, code_step: 1, vref_en: 0, vref_start: 0,
                             vref_end: 0, vref_step: 1, repeats: 1, min_width: 8, edge_zeros: 4,
                             edge_offset: 8'(-2)};
    cfg.sweep[STEP_RDEYE] = '{code_start: 50, code_end: 210, code_step: 1, vref_en: 1, vref_start: 80,
                              vref_end: 176, vref_step: 32, repeats: 1, min_width: 8, edge_zeros: 4,
                              edge_offset: 0};
    cfg.sweep[STEP_WREYE] = '{code_start: 50, code_end: 210, code_step: 1, vref_en: 1, vref_start: 20,
                              vref_end: 100, vref_step: 40, repeats: 1, min_width: 8, edge_zeros: 4,
                              edge_offset: 0};
  endtask

  // codes of every trained rank, read through the window, against the reference
  tb_codes_t prior[NUM_CH][NUM_RANKS];

  tb_codes_t trained[NUM_SP][NUM_CH][NUM_RANKS];


  // every stored code of a set point against what training left there
  task automatic check_kept(int s, string what);
    tb_codes_t got;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        read_rank(s, c, r, got);
        checks++;
        if (got !== trained[s][c][r]) begin
          fail($sformatf("%s: stored codes of sp%0d ch%0d rank %0d changed", what, s, c, r));
          show_codes("seen", got);
          show_codes("trained", trained[s][c][r]);
        end
      end
    end
  endtask

  function automatic logic [7:0][63:0] pack_words(tb_codes_t r);
    logic [7:0][63:0] w;
    w = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < LANE_DQ; b++) begin
        w[CW_RD_DQ0+l][8*b+:8] = r.rd_dq[l][b];
        w[CW_WR_DQ0+l][8*b+:8] = r.wr_dq[l][b];
      end
      w[CW_DMI_DQS][8*l+:8] = r.rd_dq[l][8];
      w[CW_DMI_DQS][8*(2+l)+:8] = r.wr_dq[l][8];
      w[CW_DMI_DQS][8*(4+l)+:8] = r.wr_dqs[l];
      w[CW_DMI_DQS][8*(6+l)+:8] = r.gate[l];
      w[CW_READ][8*l+:8] = r.rd_dqs[l];
      w[CW_READ][8*(2+l)+:8] = r.rd_vref[l];
      w[CW_REF][16*l+:16] = r.d0[l];
      w[CW_REF][32+16*l+:16] = r.e0_rd[l];
      w[CW_CA][24+16*l+:16] = r.e0_gate[l];
    end
    w[CW_READ][39:32] = r.vref_dq;
    w[CW_CA][7:0] = r.ca;
    w[CW_CA][15:8] = r.cs;
    w[CW_CA][23:16] = r.vref_ca;
    return w;
  endfunction

  // put a set point's trained codes back through the window
  task automatic restore(int s);
    logic [7:0][63:0] w;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        w = pack_words(trained[s][c][r]);
        for (int i = 0; i < CODE_WORDS; i++) win_write(s, c, r, i, w[i]);
      end
    end
  endtask

  task automatic snapshot(int s);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (cfg.ranks[r]) read_rank(s, c, r, prior[c][r]);
      end
    end
  endtask

  task automatic train_and_check(int s, logic [NUM_STEPS-1:0] steps, logic [NUM_RANKS-1:0] ranks = '1,
                                 logic [NUM_CH-1:0] chs = '1, logic [NUM_ERR-1:0] more_errs = '0,
                                 logic [NUM_STEPS-1:0] applied = '1, logic [NUM_RANKS-1:0] skipped = '0);
    tb_codes_t got;
    expect_t e;
    logic [LANES*NUM_CH-1:0] eye_lanes;
    logic [LANES*NUM_CH-1:0] edge_lanes;
    logic [NUM_ERR-1:0] errs;
    logic [31:0] lane_err;
    snapshot(s);
    irq_clear();
    train(s, steps, ranks, chs);
    eye_lanes = '0;
    edge_lanes = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        logic [NUM_STEPS-1:0] ran;
        if (!(cfg.ranks[r] && ranks[r] && chs[c])) continue;
        ran = skipped[r] ? '0 : steps & applied;
        e = ref_start(s, c, r, ran, prior[c][r]);
        if (ran[STEP_BASE]) ref_base(s, c, r, e);
        read_rank(s, c, r, got);
        check_rank("training", s, c, r, ran, got, e);
        trained[s][c][r] = got;
        if (s == tb_trn_top.u_mc.sp) begin
          for (int l = 0; l < LANES; l++) begin
            if (ran[STEP_WREYE] && e.lane_has_write[l]) begin
              ref_wo[c][r][l] = 0;
              ref_wo_known[c][r][l] = 1;
            end
          end
          check_tracked(s, c, r, got, "active codes");
        end
        for (int l = 0; l < LANES; l++) begin
          eye_lanes[2*c+l] |= e.lane_err[l];
          edge_lanes[2*c+l] |= e.edge_err[l];
        end
      end
    end
    errs = more_errs;
    errs[ERR_EYE] |= |eye_lanes;
    errs[ERR_EDGE] |= |edge_lanes;
    expect_errors(errs, $sformatf("training of set point %0d", s));
    reg_read(R_LANE_ERR, lane_err);
    if (lane_err[3:0] !== eye_lanes || lane_err[11:8] !== edge_lanes)
      fail($sformatf("LANE_ERR %h, expected eye %b edge %b", lane_err, eye_lanes, edge_lanes));
  endtask

  // BASE: D and d0 from the count of each lane, the write offset 0
  task automatic ref_base(int s, int c, int r, ref expect_t e);
    logic [31:0] counts;
    reg_read(R_OSC_COUNT + 12'(8 * c + 4 * r), counts);
    $display("BASE sp%0d ch%0d rank %0d: OSC_COUNT %h", s, c, r, counts);

    // with x16 dies lane 1 takes the count of byte 0, the same as lane 0
    if (!cfg.byte_mode && counts[31:16] !== counts[15:0])
      fail($sformatf("BASE sp%0d ch%0d rank %0d: OSC_COUNT lane 1 %0d differs from lane 0 %0d with x16 dies", s, c, r,
                     counts[31:16], counts[15:0]));
    for (int l = 0; l < LANES; l++) begin
      int count;
      int m;
      count = int'(counts[16*(cfg.byte_mode ? l : 0)+:16]);
      if (tb_trn_top.u_phy.u_phy.osc_fault[c][r][cfg.byte_mode ? l : 0] != trn_phy_pkg::OSC_NORMAL) continue;
      if (!count_ok(c, r, l, s, count))
        fail($sformatf("BASE sp%0d ch%0d rank %0d lane %0d: count %0d, the device counts about %0d", s, c, r, l, count,
                       tb_trn_top.u_phy.expected_count(c, r, cfg.byte_mode ? l : 0,
                                                       real'(cfg.sp[s].osc_run) * real'(fly_tb_pkg::PERIOD_PS[s]) / 1000.0)));
      if (count == 0 || count == 16'hffff) continue;
      m = delay_of(int'(cfg.sp[s].osc_ps), count);
      e.codes.d0[l] = 16'(m);
      e.d0_free[l] = 0;
      ref_d[c][r][l] = m;
      ref_d_measured[c][r][l] = 1;
      ref_d_known[c][r][l] = 1;
      ref_cand_held[c][r][l] = 0;
      ref_wo[c][r][l] = 0;
      ref_wo_known[c][r][l] = 1;
    end
  endtask

  // ports of the active set point against its stored codes plus the offsets the testbench expects
  task automatic check_tracked(int s, int c, int r, tb_codes_t stored, string what);
    tb_codes_t seen;
    tb_codes_t want;
    seen = port_codes(c, r);
    want = tracked_view(s, c, r, stored, seen);
    checks++;
    if (seen !== want) begin
      fail($sformatf("%s: ch%0d rank %0d codes at the phy ports differ from trained plus offset", what, c, r));
      show_codes("seen", seen);
      show_codes("expected", want);
    end
  endtask

  // bring-up: default fill, first switch, one set point with every step
  task automatic test_bringup();
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f, 2'b01);
    traffic_for(4000);
  endtask

  // stored codes of a set point drive the phy once it is active
  task automatic check_active(int s, string what);
    tb_codes_t stored;
    logic [31:0] st;
    reg_read(R_STATUS, st);
    checks++;
    if (st[9:8] !== 2'(s)) fail($sformatf("%s: ACTIVE_SP %0d, expected %0d", what, st[9:8], s));
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        read_rank(s, c, r, stored);
        check_tracked(s, c, r, stored, what);
      end
    end
  endtask

  // three set points: cbt of each before the switch to it, the other steps after
  task automatic test_train3(logic [NUM_RANKS-1:0] ranks, bit byte_mode);
    cfg.ranks = ranks;
    cfg.byte_mode = byte_mode;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    for (int s = 1; s < NUM_SP; s++) begin
      train_and_check(s, 6'h01);
      switch_to(s);
      check_active(s, $sformatf("after the switch to %0d", s));
      train_and_check(s, 6'h3e);
    end

    // refresh and traffic only once every set point is trained, as the long windows need
    for (int s = 0; s < NUM_SP; s++) begin
      switch_to(s);
      check_active(s, $sformatf("back at set point %0d", s));
      traffic_for(2000);
    end
  endtask

  // BASE in the window of the steps before it, on one die of two ranks and two channels
  task automatic test_base_ranks();
    logic [31:0] first[NUM_CH][NUM_RANKS];
    logic [31:0] count;
    cfg.ranks = 2'b11;
    mission_cfg();
    bring_up();
    cfg.win_per_step = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        reg_read(R_OSC_COUNT + 12'(8 * c + 4 * r), first[c][r]);
      end
    end
    train_and_check(0, 6'h3f, 2'b01, 2'b01);

    // the round of BASE reads no count of a die outside the start
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (c == 0 && r == 0) continue;
        reg_read(R_OSC_COUNT + 12'(8 * c + 4 * r), count);
        checks++;
        if (count !== first[c][r])
          fail($sformatf("BASE of ch0 rank 0: OSC_COUNT of ch%0d rank %0d is %h, was %h", c, r, count,
                         first[c][r]));
      end
    end
  endtask

  task automatic program_tracking();
    reg_write(R_TRK_CTRL, {16'd0, cfg.recenter_span, 2'd0, cfg.recenter_after_switch, cfg.trk_after_switch,
                           cfg.gate_en, cfg.rd_en, cfg.osc_timer, cfg.osc_en});
    reg_write(R_OSC_LIMIT, {4'd0, cfg.osc_limit, 4'd0, cfg.osc_threshold});
    reg_write(R_VOTE, {cfg.gap_timeout, cfg.gate_threshold, cfg.vote_threshold});
    for (int p = 0; p < NUM_SP; p++) reg_write(R_SP + 12'(32 * p + 16), sp_words(cfg.sp[p])[4]);
    if (cfg.osc_en && (cfg.trk_after_switch || cfg.sp[0].osc_interval != 0 || cfg.sp[1].osc_interval != 0
                       || cfg.sp[2].osc_interval != 0))
      drift_unknown();
    if (cfg.rd_en || cfg.gate_en) ref_e_known = 0;
  endtask

  // write codes against the drifting write eye, within the tracking tolerance
  task automatic check_write_tracking(int s, int tolerance, string what);
    tb_codes_t got;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        got = port_codes(c, r);
        checks++;
        for (int l = 0; l < LANES; l++) begin
          for (int b = 0; b < LANE_BITS; b++) begin
            real centre;
            centre = tb_trn_top.u_phy.wr_centre(s, c, r, l, b);
            if (abs_int(int'(got.wr_dq[l][b]) - int'($floor(centre))) > tolerance)
              fail($sformatf("%s: ch%0d rank %0d lane %0d bit %0d write code %0d, eye centre now %0.1f", what, c, r,
                             l, b, got.wr_dq[l][b], centre));
          end
        end
      end
    end
  endtask

  task automatic check_read_tracking(int s, int tolerance, string what);
    tb_codes_t got;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        got = port_codes(c, r);
        checks++;
        for (int l = 0; l < LANES; l++) begin
          real arrival;
          for (int b = 0; b < LANE_BITS; b++) begin
            real centre;
            int pos;
            centre = tb_trn_top.u_phy.rd_centre(s, c, r, l, b);
            pos = int'(got.rd_dqs[l]) + int'(got.rd_dq[l][b]);
            if (abs_int(pos - int'($floor(centre))) > tolerance)
              fail($sformatf("%s: ch%0d rank %0d lane %0d bit %0d read position %0d, eye centre now %0.1f", what, c,
                             r, l, b, pos, centre));
          end
          arrival = real'(tb_trn_top.u_phy.gate_edge(s, c, r, l) + int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
          if (abs_int(int'(got.gate[l]) - int'(arrival)) > tolerance)
            fail($sformatf("%s: ch%0d rank %0d lane %0d gate code %0d, edge plus offset now %0.1f", what, c, r, l,
                           got.gate[l], arrival));
        end
      end
    end
  endtask

  // tracking windows against their budget
  task automatic check_round_budget(int s, int first_window);
    int budget;
    budget = int'(cfg.sp[s].guard) + int'(cfg.sp[s].osc_run) + int'(cfg.sp[s].t_osco) + 64;
    for (int i = first_window; i < tb_trn_top.u_mc.window_lens.size(); i++) begin
      $display("tracking window %0d: bus owned %0d cycles, budget %0d", i, tb_trn_top.u_mc.window_lens[i], budget);
      checks++;
      if (tb_trn_top.u_mc.window_lens[i] > budget)
        fail($sformatf("tracking window %0d owned the bus %0d cycles, budget guard + run + tOSCO + 64 = %0d", i,
                       tb_trn_top.u_mc.window_lens[i], budget));
    end
  endtask

  // write tracking under drift of tDQS2DQ alone, with traffic
  task automatic test_osc_drift(logic [NUM_RANKS-1:0] ranks, bit byte_mode, real rate, int us, bit two_delays);
    int first;
    cfg.ranks = ranks;
    cfg.byte_mode = byte_mode;
    mission_cfg();
    bring_up();
    if (two_delays) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          tb_trn_top.u_phy.set_dqs2dq(c, r, 0, 300.0);
          tb_trn_top.u_phy.set_dqs2dq(c, r, 1, 600.0);
        end
      end
    end
    train_and_check(0, 6'h3f);
    cfg.osc_en = 1;
    cfg.sp[0].osc_interval = 4;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 20;
    program_tracking();
    irq_clear();
    first = tb_trn_top.u_mc.window_lens.size();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int d = 0; d < 2; d++) tb_trn_top.u_phy.set_dqs2dq_drift(c, r, d, rate);
      end
    end
    for (int i = 0; i < us / 10; i++) begin
      traffic_for(int'(10000.0 / 1.875));
      check_osc_tracking(0, 1, $sformatf("after %0d us of drift", 10 * (i + 1)));
      check_read_held(0, 0, $sformatf("after %0d us of drift", 10 * (i + 1)));
    end
    expect_errors('0, "write tracking");
    check_round_budget(0, first);
    if (tb_trn_top.u_mc.window_lens.size() - first < us / 4)
      fail($sformatf("only %0d tracking rounds in %0d us", tb_trn_top.u_mc.window_lens.size() - first, us));

    // with the rounds stopped, the stored codes are the trained ones and the ports carry the last offset
    cfg.osc_en = 0;
    program_tracking();
    wait_idle(ST_TRK_BUSY, 4000, "last oscillator round", 8);
    cycles(400);
    check_kept(0, "after the drift");
    check_osc_tracking(0, 0, "after the drift, rounds stopped");
  endtask

  // A check may only use the counts of a round whose ROUND event was seen, with its offsets applied in the
  // write gap after it. While rounds run, the check waits for the next event.
  task automatic settle_round(string what);
    reg_write(R_IRQ_STATUS, 32'(1) << (IRQ_EV0 + EV_ROUND));
    wait_round(what);
    write_gap();
  endtask

  // no round running or due: new counts since the last round seen must come with a ROUND event
  task automatic rounds_quiet(string what);
    logic [31:0] st;
    irq_status(st);
    if (st[IRQ_EV0+EV_ROUND]) round_count = window_count;
    else if (window_count != round_count) fail($sformatf("%s: counts read with no ROUND event since", what));
    write_gap();
  endtask

  task automatic write_gap();
    for (int c = 0; c < NUM_CH; c++) while (wr_busy[c]) cycles(1);
    cycles(3);
  endtask

  // Write codes of set point s against the arithmetic of the specification on the counts of the last round
  // seen, and against the eye within OSC_THRESHOLD + 1 codes plus the drift since that count.
  task automatic check_osc_tracking(int s, bit rounds_running, string what);
    tb_codes_t stored[NUM_CH][NUM_RANKS];
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) if (cfg.ranks[r]) read_rank(s, c, r, stored[c][r]);
    end
    if (rounds_running) settle_round(what);
    else rounds_quiet(what);

    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        tb_codes_t got;
        if (!cfg.ranks[r]) continue;
        got = port_codes(c, r);
        checks++;
        for (int l = 0; l < LANES; l++) begin
          int d;
          int count;
          int m;
          int off;
          int lag;
          int allowed;
          d = cfg.byte_mode ? l : 0;
          count = int'(round_count[c][r][d]);
          m = delay_of(int'(cfg.sp[s].osc_ps), count);
          off = (stored[c][r].d0[l] == 0) ? 0 : offset_of(code_scale(s), m, int'(stored[c][r].d0[l]));
          lag = int'($ceil(abs_real(tb_trn_top.u_phy.dqs2dq_ps(c, r, d) - real'(m) / 16.0)
                           / tb_trn_top.u_phy.code_delay_ps(s)));
          allowed = int'((cfg.osc_threshold == 0) ? 1 : cfg.osc_threshold) + 1 + lag;
          for (int b = 0; b < LANE_BITS; b++) begin
            int want;
            real centre;
            want = sat_code(int'(stored[c][r].wr_dq[l][b]) + off);
            if (int'(got.wr_dq[l][b]) != want)
              fail($sformatf("%s: ch%0d rank %0d lane %0d bit %0d write code %0d, trained %0d plus offset %0d (count %0d, d0 %0d)",
                             what, c, r, l, b, got.wr_dq[l][b], stored[c][r].wr_dq[l][b], off, count,
                             stored[c][r].d0[l]));
            centre = tb_trn_top.u_phy.wr_centre(s, c, r, l, b);
            if (abs_int(int'(got.wr_dq[l][b]) - int'($floor(centre))) > allowed)
              fail($sformatf("%s: ch%0d rank %0d lane %0d bit %0d write code %0d, eye centre now %0.1f, allowed %0d",
                             what, c, r, l, b, got.wr_dq[l][b], centre, allowed));
          end
        end
      end
    end
  endtask

  // codes that tracking must leave alone: write DQS always, and the read codes (within slack) and vref
  task automatic check_read_held(int s, int slack, string what);
    tb_codes_t got;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        got = port_codes(c, r);
        checks++;
        for (int l = 0; l < LANES; l++) begin
          if (got.wr_dqs[l] !== trained[s][c][r].wr_dqs[l])
            fail($sformatf("%s: ch%0d rank %0d lane %0d write DQS code %0d, trained %0d", what, c, r, l,
                           got.wr_dqs[l], trained[s][c][r].wr_dqs[l]));
          if (got.rd_vref[l] !== trained[s][c][r].rd_vref[l] || got.rd_dq[l] !== trained[s][c][r].rd_dq[l])
            fail($sformatf("%s: ch%0d rank %0d lane %0d read deskew or vref moved", what, c, r, l));
          if (abs_int(int'(got.rd_dqs[l]) - int'(trained[s][c][r].rd_dqs[l])) > slack)
            fail($sformatf("%s: ch%0d rank %0d lane %0d read DQS code %0d, trained %0d", what, c, r, l,
                           got.rd_dqs[l], trained[s][c][r].rd_dqs[l]));
        end
      end
    end
  endtask

  // read tracking under drift of tDQSCK alone, with traffic
  task automatic test_dqsck_drift(real rate, int us);
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    cfg.vote_threshold = 8;
    cfg.gate_threshold = 8;
    program_tracking();
    tb_trn_top.u_phy.set_gate_window(128, 16, -int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
    irq_clear();
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqsck_drift(c, 0, rate);
    tb_trn_top.u_mc.traffic_gap = 2;
    tb_trn_top.u_mc.write_percent = 20;
    for (int i = 0; i < us / 10; i++) begin
      traffic_for(int'(10000.0 / 1.875));
      check_read_tracking(0, 3, $sformatf("after %0d us of drift", 10 * (i + 1)));

      // the phase detector stays balanced, so the data loop only dithers around the trained code
      check_read_held(0, 1, $sformatf("after %0d us of drift", 10 * (i + 1)));
    end
    expect_errors('0, "read tracking");
    checks++;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        if (abs_int(int'(tb_trn_top.phy_gate_code[c][0][l]) - int'(trained[0][c][0].gate[l])) < 4)
          fail($sformatf("ch%0d lane %0d gate moved only from %0d to %0d under tDQSCK drift", c, l,
                         trained[0][c][0].gate[l], tb_trn_top.phy_gate_code[c][0][l]));
      end
    end
  endtask


  // One round on request, against the rules of the specification: the count read gives M, D follows M within
  // OSC_LIMIT, a step beyond it is held as a candidate and confirmed by a second round at once, and an offset
  // that moves by OSC_THRESHOLD or more is applied. Traffic is off, so every offset finds its gap at once.
  task automatic osc_round(int s, logic [NUM_ERR-1:0] expected_errors, string what, bit check_scenario = 1);
    tb_codes_t stored[NUM_CH][NUM_RANKS];
    logic [31:0] counts;
    logic [31:0] st;
    logic [NUM_ERR-1:0] errs;
    int rounds;
    int windows;
    bit confirm;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        read_rank(s, c, r, stored[c][r]);
        check_tracked(s, c, r, stored[c][r], $sformatf("%s, before the round", what));
      end
    end
    irq_clear();
    windows = tb_trn_top.u_mc.windows;
    command(CMD_OSC_NOW);
    wait_round(what);

    // a round whose result is held as a candidate is followed by its confirming round
    errs = '0;
    confirm = 0;
    irq_status(st);
    if (st[ERR_OSC_LIMIT]) begin
      reg_write(R_IRQ_STATUS, 32'(1) << (IRQ_EV0 + EV_ROUND));
      wait_round({what, ", confirming round"});
      confirm = 1;
    end
    wait_idle(ST_TRK_BUSY, 4000, "oscillator round", 8);
    cycles(300);
    checks++;
    if (tb_trn_top.u_mc.windows - windows != 1 + int'(confirm))
      fail($sformatf("%s: %0d windows for the round", what, tb_trn_top.u_mc.windows - windows));
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        tb_codes_t now_stored;
        if (!cfg.ranks[r]) continue;
        reg_read(R_OSC_COUNT + 12'(8 * c + 4 * r), counts);
        for (int l = 0; l < LANES; l++) begin
          int count;
          int m;
          int d_before;
          count = int'(counts[16*l+:16]);
          d_before = ref_d[c][r][l];
          if (!count_ok(c, r, l, s, count) && tb_trn_top.u_phy.u_phy.osc_fault[c][r][cfg.byte_mode ? l : 0] == 0)
            fail($sformatf("%s: ch%0d rank %0d lane %0d count %0d, the device counts about %0d", what, c, r, l, count,
                           tb_trn_top.u_phy.expected_count(c, r, cfg.byte_mode ? l : 0,
                                                           real'(cfg.sp[s].osc_run) * real'(fly_tb_pkg::PERIOD_PS[s]) / 1000.0)));
          if (count == 0 || count == 16'hffff) begin
            errs[ERR_OSC_COUNT] = 1;
            continue;
          end
          m = delay_of(int'(cfg.sp[s].osc_ps), count);
          if (osc_result(c, r, l, m)) begin
            errs[ERR_OSC_LIMIT] = 1;
            if (confirm) void'(osc_result(c, r, l, m));
          end
          if (ref_d[c][r][l] != d_before) begin
            int now_offset;
            now_offset = write_offset_of(s, c, r, l, int'(stored[c][r].d0[l]));
            if (abs_int(now_offset - ref_wo[c][r][l]) >= int'((cfg.osc_threshold == 0) ? 1 : cfg.osc_threshold))
              ref_wo[c][r][l] = now_offset;
          end
          for (int b = 0; b < LANE_BITS; b++) begin
            int v;
            v = int'(stored[c][r].wr_dq[l][b]) + ref_wo[c][r][l];
            if (v != sat_code(v)) errs[ERR_CLAMP] = 1;
          end
          $display("%s: ch%0d rank %0d lane %0d count %0d M %0d D %0d d0 %0d offset %0d", what, c, r, l, count, m,
                   ref_d[c][r][l], stored[c][r].d0[l], ref_wo[c][r][l]);
        end
        check_tracked(s, c, r, stored[c][r], what);
        read_rank(s, c, r, now_stored);
        if (now_stored !== stored[c][r]) begin
          fail($sformatf("%s: ch%0d rank %0d stored codes changed by the round", what, c, r));
          show_codes("seen", now_stored);
          show_codes("before", stored[c][r]);
        end
      end
    end
    if (check_scenario && errs !== expected_errors)
      fail($sformatf("%s: the scenario should raise %b, the reference predicts %b", what, expected_errors, errs));
    expect_errors(errs, what);
  endtask

  task automatic wait_round(string what);
    logic [31:0] st;
    int n;
    n = 0;
    do begin
      cycles(32);
      irq_status(st);
      n++;
    end while (!st[IRQ_EV0+EV_ROUND] && n < 200);
    if (!st[IRQ_EV0+EV_ROUND]) fail($sformatf("%s: no ROUND event", what));
    round_count = window_count;
  endtask

  // one measurement of a die against the drift state; returns whether it was held as a candidate
  function automatic bit osc_result(int c, int r, int l, int m);
    int limit;
    limit = 16 * int'(cfg.osc_limit);
    if (!ref_d_measured[c][r][l] || abs_int(m - ref_d[c][r][l]) <= limit) begin
      ref_d[c][r][l] = m;
      ref_d_measured[c][r][l] = 1;
      ref_cand_held[c][r][l] = 0;
      return 0;
    end
    if (ref_cand_held[c][r][l] && abs_int(m - ref_cand[c][r][l]) <= limit) begin
      ref_d[c][r][l] = m;
      ref_cand_held[c][r][l] = 0;
      return 0;
    end
    ref_cand[c][r][l] = m;
    ref_cand_held[c][r][l] = 1;
    return 1;
  endfunction

  task automatic set_delay_all(real ps0, real ps1);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        tb_trn_top.u_phy.set_dqs2dq(c, r, 0, ps0);
        tb_trn_top.u_phy.set_dqs2dq(c, r, 1, ps1);
      end
    end
  endtask

  // oscillator arithmetic, limit, bad counts and clamping, one round at a time
  task automatic test_osc_rounds();
    logic [63:0] word;
    cfg.ranks = 2'b11;
    cfg.byte_mode = 1;
    mission_cfg();
    bring_up();
    set_delay_all(400.0, 500.0);
    train_and_check(0, 6'h3f);
    cfg.osc_en = 1;
    cfg.osc_threshold = 2;
    cfg.osc_limit = 20;
    program_tracking();

    osc_round(0, '0, "no drift");
    set_delay_all(412.0, 515.0);
    osc_round(0, '0, "drift of 12 and 15 ps");
    osc_round(0, '0, "the same drift again");
    set_delay_all(520.0, 640.0);
    osc_round(0, err_bit(ERR_OSC_LIMIT), "step beyond the limit, confirmed by a second round");
    set_delay_all(412.0, 515.0);
    tb_trn_top.u_phy.fault_osc_count(0, 0, 0, trn_phy_pkg::OSC_ZERO);
    tb_trn_top.u_phy.fault_osc_count(1, 1, 1, trn_phy_pkg::OSC_SATURATED);
    osc_round(0, err_bit(ERR_OSC_COUNT) | err_bit(ERR_OSC_LIMIT), "zero and saturated counts, and a step back");
    tb_trn_top.u_phy.fault_osc_count(0, 0, 0, trn_phy_pkg::OSC_NORMAL);
    tb_trn_top.u_phy.fault_osc_count(1, 1, 1, trn_phy_pkg::OSC_NORMAL);
    osc_round(0, err_bit(ERR_OSC_LIMIT), "the faulted dies back");

    // a trained code near the top of its range, then a positive change
    win_read(0, 1, 0, CW_WR_DQ0, word);
    word[7:0] = 8'd253;
    win_write(0, 1, 0, CW_WR_DQ0, word);
    set_delay_all(430.0, 530.0);
    osc_round(0, err_bit(ERR_CLAMP), "change that clamps");
  endtask

  localparam logic [NUM_STEPS-1:0] S_CBT = 6'h01;
  localparam logic [NUM_STEPS-1:0] S_WL = 6'h02;
  localparam logic [NUM_STEPS-1:0] S_GATE = 6'h04;
  localparam logic [NUM_STEPS-1:0] S_RDEYE = 6'h08;
  localparam logic [NUM_STEPS-1:0] S_WREYE = 6'h10;
  localparam logic [NUM_STEPS-1:0] S_BASE = 6'h20;

  function automatic logic [NUM_ERR-1:0] err_bit(err_e e);
    return NUM_ERR'(1) << e;
  endfunction

  // a window's end against the deadline bound
  task automatic check_window_end(int index, longint deadline, string what);
    longint bound;
    bound = deadline + longint'(cfg.timeout) + 32;
    checks++;
    if (index >= tb_trn_top.u_mc.window_lens.size()) begin
      fail($sformatf("%s: no window", what));
    end else begin
      $display("%s: window of %0d cycles, bound %0d", what, tb_trn_top.u_mc.window_lens[index], bound);
      if (tb_trn_top.u_mc.window_lens[index] > bound)
        fail($sformatf("%s: mc_phyupd_req fell %0d cycles after the acknowledge, bound deadline + TIMEOUT + 32 = %0d",
                       what, tb_trn_top.u_mc.window_lens[index], bound));
    end
  endtask

  // a closed eye on one read bit and one write bit, then a sweep without an edge on a lane of each edge step
  task automatic test_err_eye();
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, S_CBT | S_WL | S_GATE);
    tb_trn_top.u_phy.fault_closed_eye(trn_phy_pkg::PATH_RD, 0, 0, 0, 1, 3);
    train_and_check(0, S_RDEYE);

    // the closed read bit fails every write point of its bit, and the closed write bit of channel 1 fails at
    // every vref, so every vref ties at a narrowest width of 0
    tb_trn_top.u_phy.fault_closed_eye(trn_phy_pkg::PATH_WR, 0, 1, 0, 0, 5);
    train_and_check(0, S_WREYE);
  endtask

  task automatic test_err_edge();
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    tb_trn_top.u_phy.fault_no_edge(trn_phy_pkg::EDGE_WL, 1, 0, 0);
    tb_trn_top.u_phy.fault_no_edge(trn_phy_pkg::EDGE_GATE, 0, 0, 1);
    train_and_check(0, S_WL | S_GATE);
  endtask

  // read data and samples that never return: the step stops, writes nothing, and the start ends
  task automatic test_err_timeout();
    int first;
    cfg.ranks = 2'b11;
    mission_cfg();
    bring_up();
    train_and_check(0, S_CBT);
    first = tb_trn_top.u_mc.window_lens.size();
    tb_trn_top.u_phy.fault_drop_samples(1, 1);
    train_and_check(0, S_WL | S_GATE | S_RDEYE, '1, '1, err_bit(ERR_TIMEOUT), '0);
    train_and_check(0, S_WL | S_GATE | S_RDEYE | S_WREYE);

    // a lost read burst, then mission reads that must still reach the controller
    tb_trn_top.u_phy.fault_drop_reads(0, 1);
    train_and_check(0, S_RDEYE | S_WREYE, '1, '1, err_bit(ERR_TIMEOUT), '0);
    traffic_for(3000);
  endtask

  // a window that reaches its deadline: drained, released, the start ended with nothing of the cut step
  task automatic test_err_deadline();
    int first;
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, S_CBT | S_WL | S_GATE);
    cfg.trn_deadline = 4000;
    reg_write(R_TRN_DEADLINE, cfg.trn_deadline);
    first = tb_trn_top.u_mc.window_lens.size();
    train_and_check(0, S_RDEYE | S_WREYE, '1, '1, err_bit(ERR_DEADLINE), '0);
    check_window_end(first, cfg.trn_deadline, "training deadline");
    cfg.win_per_step = 0;
    cfg.trn_deadline = 30000;
    reg_write(R_TRN_DEADLINE, cfg.trn_deadline);
    first = tb_trn_top.u_mc.window_lens.size();
    train_and_check(0, S_RDEYE | S_WREYE, '1, '1, err_bit(ERR_DEADLINE), S_RDEYE);
    check_window_end(first, cfg.trn_deadline, "training deadline in the second step");
    cfg.trn_deadline = 32'h0100_0000;
    reg_write(R_TRN_DEADLINE, cfg.trn_deadline);
    train_and_check(0, S_RDEYE | S_WREYE);
  endtask

  // refused starts run nothing
  task automatic refused_start(logic [NUM_STEPS-1:0] steps, int target, logic [NUM_RANKS-1:0] ranks,
                               logic [NUM_CH-1:0] chs, string what);
    int windows;
    logic [31:0] st;
    tb_cfg_t saved;
    saved = cfg;
    windows = tb_trn_top.u_mc.windows;
    cfg.steps = steps;
    cfg.target_sp = SP_W'(target);
    cfg.start_ranks = ranks;
    cfg.start_chs = chs;
    reg_write(R_TRAIN, train_word(cfg));
    irq_clear();
    command(CMD_START);
    cycles(200);
    irq_status(st);
    checks++;
    if (st[NUM_ERR-1:0] !== err_bit(ERR_START) || st[IRQ_EV0+EV_DONE])
      fail($sformatf("%s: IRQ_STATUS %h, expected START alone", what, st));
    reg_read(R_STATUS, st);
    if (st[ST_BUSY] || tb_trn_top.u_mc.windows != windows || tb_trn_top.mc_phyupd_req)
      fail($sformatf("%s: the refused start ran", what));
    cfg = saved;
  endtask

  task automatic test_err_start();
    logic [31:0] st;
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    refused_start(S_CBT, 3, 2'b01, 2'b11, "target set point 3");
    refused_start(S_WL, 1, 2'b01, 2'b11, "write leveling of an inactive set point");
    refused_start(S_CBT, 0, 2'b10, 2'b11, "no present rank");
    refused_start(S_CBT, 0, 2'b01, 2'b00, "no channel");

    // a second start while the first runs
    cfg.target_sp = 0;
    cfg.steps = S_CBT | S_WL;
    cfg.start_ranks = 2'b01;
    cfg.start_chs = 2'b11;
    reg_write(R_TRAIN, train_word(cfg));
    irq_clear();
    command(CMD_START);
    cycles(50);
    command(CMD_START);
    wait_idle(ST_BUSY, 2_000_000, "first start", 256);
    irq_status(st);
    checks++;
    if (st[NUM_ERR-1:0] !== err_bit(ERR_START) || !st[IRQ_EV0+EV_DONE])
      fail($sformatf("start while busy: IRQ_STATUS %h, expected START and DONE", st));
    train_and_check(0, 6'h3f);
  endtask

  // code writes through the window are refused while training runs, and reads go on
  task automatic test_err_apb_write();
    logic [63:0] word;
    logic [63:0] again;
    logic [31:0] st;
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    win_read(0, 0, 0, CW_READ, word);
    cfg.steps = S_RDEYE;
    reg_write(R_TRAIN, train_word(cfg));
    command(CMD_START);
    cycles(300);
    reg_read(R_STATUS, st);
    if (!st[ST_BUSY]) fail("training not running when the code write is tried");
    reg_write(R_WIN_ADDR, {25'd0, 2'd0, 1'd0, 1'd0, 3'(CW_READ)});
    reg_write(R_WIN_DATA_LO, ~word[31:0]);
    reg_write(R_WIN_CMD, 32'h2, 1);
    reg_write(R_WIN_ADDR, {25'd0, 2'd3, 1'd0, 1'd0, 3'd0}, 1);
    reg_write(R_WIN_CMD, 32'h3, 1);
    reg_write(R_IRQ_STATUS + 12'h2, 32'h0, 1);
    reg_write(R_STATUS, 32'h0, 1);
    reg_write(12'h058, 32'h0, 1);
    win_read(0, 0, 0, CW_READ, again);
    wait_idle(ST_BUSY, 2_000_000, "training", 256);
    cfg.trn_deadline = 32'h0100_0000;
    train_and_check(0, S_WREYE);
    win_read(0, 0, 0, CW_READ, again);
    checks++;
    if (again[31:0] === ~word[31:0]) fail("a refused code write changed the word");
  endtask

  // abort ends the start at a point boundary with no error
  task automatic test_abort();
    logic [31:0] st;
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, S_CBT | S_WL | S_GATE);
    snapshot(0);
    cfg.steps = S_RDEYE | S_WREYE;
    reg_write(R_TRAIN, train_word(cfg));
    irq_clear();
    command(CMD_START);
    cycles(3000);
    command(CMD_ABORT);
    wait_idle(ST_BUSY, 20000, "aborted start", 16);
    irq_status(st);
    checks++;
    if (st[NUM_ERR-1:0] !== '0 || !st[IRQ_EV0+EV_DONE]) fail($sformatf("abort: IRQ_STATUS %h, expected DONE alone", st));
    for (int c = 0; c < NUM_CH; c++) begin
      tb_codes_t got;
      read_rank(0, c, 0, got);
      if (got !== prior[c][0]) fail($sformatf("abort: ch%0d codes changed by the cut step", c));
    end
    train_and_check(0, S_RDEYE | S_WREYE | S_BASE);
  endtask

  // one cbt start cut in its cs sweep, by ABORT or by a deadline that expires there: ca, cs and vref_ca stay
  task automatic cbt_cs_cut(int s, bit by_deadline, ref longint to_cs, input string what);
    logic [CODE_W-1:0] cs_before;
    logic [CODE_W-1:0] cs_cut;
    longint ack_at;
    bit in_cs;
    bit aborted;

    // stored codes that no sweep of this step can find, so that any write of the step shows
    for (int c = 0; c < NUM_CH; c++) begin
      tb_codes_t moved;
      logic [7:0][63:0] w;
      read_rank(s, c, 0, moved);
      moved.ca = moved.ca + 3;
      moved.cs = moved.cs + 3;
      moved.vref_ca = moved.vref_ca + 5;
      w = pack_words(moved);
      win_write(s, c, 0, CW_CA, w[CW_CA]);
    end
    irq_clear();
    snapshot(s);
    cfg.target_sp = SP_W'(s);
    cfg.steps = S_CBT;
    cfg.start_ranks = 2'b01;
    reg_write(R_TRAIN, train_word(cfg));
    if (by_deadline) reg_write(R_TRN_DEADLINE, 32'(to_cs + 40 * $urandom_range(2, 60)));
    cs_before = tb_trn_top.phy_cs_code[0][0];
    command(CMD_START);
    wait (tb_trn_top.mc_phyupd_ack === 1'b1);
    ack_at = tb_trn_top.u_mc.edge_n;
    in_cs = 0;
    aborted = 0;
    fork
      begin
        wait (tb_trn_top.phy_cs_code[0][0] !== cs_before);
        in_cs = 1;
        if (!by_deadline) begin
          to_cs = tb_trn_top.u_mc.edge_n - ack_at;
          cs_cut = CODE_W'(cfg.sweep[STEP_CBT].code_start + $urandom_range(4, 100));
          wait (tb_trn_top.phy_cs_code[0][0] === cs_cut);
          command(CMD_ABORT);
          aborted = 1;
        end
      end
      wait (tb_trn_top.mc_phyupd_ack === 1'b0);
    join_any
    disable fork;
    wait_idle(ST_BUSY, 200000, what, 16);
    checks++;
    if (!in_cs || (!by_deadline && !aborted)) fail($sformatf("%s: the start ended before its cut", what));
    expect_errors(by_deadline ? err_bit(ERR_DEADLINE) : '0, what);
    for (int c = 0; c < NUM_CH; c++) begin
      tb_codes_t got;
      read_rank(s, c, 0, got);
      checks++;
      if (got !== prior[c][0]) begin
        fail($sformatf("%s: ch%0d codes changed by the cut step", what, c));
        show_codes("seen", got);
        show_codes("before", prior[c][0]);
      end
    end
    reg_write(R_TRN_DEADLINE, cfg.trn_deadline);

    // the cut step left the dram in cbt mode
    tb_trn_top.dram_reset_n = 0;
    cycles(20);
    tb_trn_top.dram_reset_n = 1;
    cycles(20);
    tb_trn_top.u_mc.zq_init();
  endtask

  // cbt of the active set point and of set point 1, with and without a vref sweep, cut after its ca sweep
  task automatic test_cbt_cs_cut();
    longint to_cs;
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    for (int vref = 1; vref >= 0; vref--) begin
      cfg.sweep[STEP_CBT].vref_en = vref[0];
      program_cfg(cfg);
      for (int s = 0; s < 2; s++) begin
        train_and_check(s, S_CBT);
        cbt_cs_cut(s, 0, to_cs, $sformatf("abort in the cs sweep of set point %0d, vref sweep %0d", s, vref));
        cbt_cs_cut(s, 1, to_cs, $sformatf("deadline in the cs sweep of set point %0d, vref sweep %0d", s, vref));
      end
    end
  endtask

  // mission mode after training: k set, refresh and traffic running
  task automatic mission_start(logic [NUM_RANKS-1:0] ranks, bit byte_mode = 0);
    cfg.ranks = ranks;
    cfg.byte_mode = byte_mode;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    cfg.osc_en = 1;
    program_tracking();
    irq_clear();
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
  endtask

  task automatic osc_now_and_wait(string what);
    logic [31:0] st;
    int n;
    drift_unknown();
    reg_write(R_IRQ_STATUS, 32'(1) << (IRQ_EV0 + EV_ROUND));
    command(CMD_OSC_NOW);
    n = 0;
    do begin
      cycles(64);
      irq_status(st);
      n++;
    end while (!st[IRQ_EV0+EV_ROUND] && n < 400);
    if (!st[IRQ_EV0+EV_ROUND]) fail($sformatf("%s: no ROUND event", what));
    round_count = window_count;
  endtask

  // refresh or precharge just before the acknowledge; the device checks the unit's first command against it
  task automatic test_guard(bit refab, bit preab);
    int first;
    mission_start(2'b11);
    tb_trn_top.u_mc.upd_refab = refab;
    tb_trn_top.u_mc.upd_preab = preab;
    first = tb_trn_top.u_mc.window_lens.size();
    for (int i = 0; i < 6; i++) begin
      cycles($urandom_range(200, 1500));
      osc_now_and_wait($sformatf("round %0d", i));
    end
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(200);
    expect_errors('0, "rounds after a refresh before the acknowledge");
    check_round_budget(0, first);
  endtask

  // a round while a rank sleeps leaves it out; its exit brings a round of its own
  task automatic test_sr_round();
    logic [31:0] before_count;
    logic [31:0] after_count;
    logic [31:0] st;
    int rounds;
    mission_start(2'b11);
    cycles(2000);
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_mc.self_refresh_enter(c, 1);
    cycles(10);
    reg_read(R_STATUS, st);
    checks++;
    if (st[23:20] !== 4'b1010) fail($sformatf("STATUS.SR %b with rank 1 of both channels asleep", st[23:20]));
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqs2dq(c, 1, 0, tb_trn_top.u_phy.dqs2dq_ps(c, 1, 0) + 10.0);
    reg_read(R_OSC_COUNT + 12'h4, before_count);
    osc_now_and_wait("round with rank 1 asleep");
    reg_read(R_OSC_COUNT + 12'h4, after_count);
    checks++;
    if (after_count !== before_count) fail("the round counted a rank in self-refresh");

    // periodic rounds that fall due while the rank sleeps
    rounds = tb_trn_top.u_mc.windows;
    cfg.sp[0].osc_interval = 6;
    program_tracking();
    cycles(6000);
    cfg.sp[0].osc_interval = 0;
    program_tracking();
    cycles(1000);
    reg_read(R_OSC_COUNT + 12'h4, after_count);
    checks++;
    if (tb_trn_top.u_mc.windows - rounds < 2) fail("no periodic round fell due while rank 1 slept");
    if (after_count !== before_count) fail("a periodic round counted a rank in self-refresh");

    // a training start skips the sleeping rank
    tb_trn_top.u_mc.traffic_on = 0;
    tb_trn_top.u_mc.refresh_on = 0;
    cycles(300);
    train_and_check(0, S_RDEYE, 2'b11, '1, err_bit(ERR_SR_SKIP), '1, 2'b10);
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;

    // the exit requests a round that includes the rank
    reg_write(R_IRQ_STATUS, 32'hffff_ffff);
    rounds = tb_trn_top.u_mc.windows;
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_mc.self_refresh_exit(c, 1);
    cycles(3000);
    reg_read(R_OSC_COUNT + 12'h4, after_count);
    checks++;
    if (tb_trn_top.u_mc.windows == rounds) fail("no round after the exit from self-refresh");
    if (!count_ok(0, 1, 0, 0, int'(after_count[15:0])))
      fail($sformatf("rank 1 count %0d after its exit, the device counts about %0d", after_count[15:0],
                     tb_trn_top.u_phy.expected_count(0, 1, 0, real'(cfg.sp[0].osc_run) * 1.875)));
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(200);
    check_write_tracking(0, 2, "after the exit round");
  endtask

  // From the second cycle after a withdrawn acknowledge the ports carry the active codes, because the controller
  // may send traffic to the rank under training at once. The check ends at the next acknowledge.
  task automatic check_withdrawn_codes(tb_codes_t active[NUM_CH][NUM_RANKS], int span);
    logic ack_q;
    logic req_q;
    bit reported[NUM_CH][NUM_RANKS];
    ack_q = 1'b0;
    req_q = 1'b0;
    forever begin
      @(posedge tb_trn_top.clk);
      if (ack_q === 1'b1 && tb_trn_top.mc_phyupd_ack !== 1'b1 && req_q === 1'b1) break;
      ack_q = tb_trn_top.mc_phyupd_ack;
      req_q = tb_trn_top.mc_phyupd_req;
    end
    note("acknowledge withdrawn");
    @(posedge tb_trn_top.clk);
    for (int i = 0; i < span && tb_trn_top.mc_phyupd_ack !== 1'b1; i++) begin
      @(negedge tb_trn_top.clk);
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (reported[c][r] || port_codes(c, r) === active[c][r]) continue;
          reported[c][r] = 1;
          fail($sformatf("withdrawal: ch%0d rank %0d ports differ from the active codes %0d cycles after the fall",
                         c, r, i + 2));
          show_codes("seen", port_codes(c, r));
          show_codes("active", active[c][r]);
        end
      end
    end
    checks++;
  endtask

  // the controller withdraws its acknowledge in a training window
  task automatic test_withdraw();
    tb_codes_t active[NUM_CH][NUM_RANKS];
    mission_cfg();
    cfg.ranks = 2'b01;
    bring_up();
    train_and_check(0, S_CBT | S_WL | S_GATE);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) active[c][r] = port_codes(c, r);
    end
    tb_trn_top.u_mc.upd_withdraw_after = $urandom_range(300, 3000);
    fork
      check_withdrawn_codes(active, 256);
    join_none
    train_and_check(0, S_RDEYE | S_WREYE, '1, '1, err_bit(ERR_WITHDRAW), '0);
    tb_trn_top.u_mc.upd_withdraw_after = -1;
    checks++;
    if (tb_trn_top.u_mc.withdrawals == 0) fail("the acknowledge was never withdrawn");
    train_and_check(0, S_RDEYE | S_WREYE | S_BASE);
  endtask

  // a frequency change withdrawn at several points returns to the old set point
  task automatic test_fc_withdraw();
    bit done;
    logic [31:0] st;
    mission_cfg();
    cfg.ranks = 2'b11;
    bring_up();
    train_and_check(0, 6'h3f);
    train_and_check(1, S_CBT);
    foreach (withdraw_points[i]) begin
      tb_trn_top.u_mc.fc_withdraw_after = withdraw_points[i];
      irq_clear();
      tb_trn_top.u_mc.switch_to(1, done);
      wait_idle(ST_FC_BUSY, 4000, "withdrawn switch", 8);
      irq_status(st);
      checks++;
      if (done) $display("switch completed before the withdrawal at %0d cycles", withdraw_points[i]);
      else begin
        if (st[IRQ_EV0+EV_SWITCH]) fail($sformatf("withdrawn switch at %0d raised SWITCH", withdraw_points[i]));
        if (tb_trn_top.model_sp !== 2'd0) fail($sformatf("withdrawn switch at %0d left the pll at %0d", withdraw_points[i],
                                                          tb_trn_top.model_sp));
        check_active(0, $sformatf("switch withdrawn after %0d cycles", withdraw_points[i]));
        check_kept(0, $sformatf("switch withdrawn after %0d cycles", withdraw_points[i]));
      end
      if (done) switch_to(0);
    end
    tb_trn_top.u_mc.fc_withdraw_after = -1;
    switch_to(1);
    check_active(1, "switch after the withdrawals");
    train_and_check(1, 6'h3e);
    switch_to(0);
    check_active(0, "back at set point 0");
    traffic_for(3000);
  endtask

  // reset of the unit alone; an apb access and a controller access start in the first cycle after it
  task automatic unit_reset(int length, bit controller_access, int access_rank, string what,
                            bit from_prior = 0, bit codes_held = 1, bit access_data = 1);
    tb_codes_t held[NUM_CH][NUM_RANKS];
    logic [31:0] id;
    bit err;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) held[c][r] = from_prior ? port_view(prior[c][r]) : port_codes(c, r);
    end
    @(posedge tb_trn_top.clk);
    tb_trn_top.trn_rst_n <= 0;
    repeat (length) begin
      @(posedge tb_trn_top.clk);
      @(negedge tb_trn_top.clk);
      for (int c = 0; c < NUM_CH; c++) for (int r = 0; r < NUM_RANKS; r++)
        if (codes_held && cfg.ranks[r] && port_codes(c, r) !== held[c][r])
          fail($sformatf("%s: codes of ch%0d rank %0d moved in reset", what, c, r));
    end
    @(posedge tb_trn_top.clk);
    tb_trn_top.trn_rst_n <= 1;
    fork
      begin
        tb_trn_top.u_apb.access(0, R_ID, '0, id, err);
        checks++;
        if (err || id !== TRN_ID) fail($sformatf("%s: apb read in the first cycle after reset gave %h, pslverr %0d",
                                                  what, id, err));
      end
      if (controller_access) tb_trn_top.u_mc.first_cycle_access(access_rank, access_data);
      if (controller_access) begin
        @(posedge tb_trn_top.clk);
        checks++;
        if (tb_trn_top.mc_cmd_valid[0] !== 1'b1 || tb_trn_top.phy_cmd_valid[0] !== 1'b1
            || tb_trn_top.phy_cmd[0] !== tb_trn_top.mc_cmd[0] || tb_trn_top.phy_cs[0] !== tb_trn_top.mc_cs[0]
            || tb_trn_top.phy_prim[0] !== '0)
          fail($sformatf("%s: the controller's command in the first cycle after the reset did not pass (mc %b/%0d, phy %b/%0d)",
                         what, tb_trn_top.mc_cmd_valid[0], tb_trn_top.mc_cmd[0], tb_trn_top.phy_cmd_valid[0],
                         tb_trn_top.phy_cmd[0]));
      end
    join
    for (int c = 0; c < NUM_CH; c++) for (int r = 0; r < NUM_RANKS; r++)
      if (codes_held && cfg.ranks[r] && port_codes(c, r) !== held[c][r])
        fail($sformatf("%s: codes of ch%0d rank %0d moved by the reset", what, c, r));
    $display("%s: reset of %0d cycles done", what, length);
  endtask

  task automatic check_reset_values();
    logic [31:0] v;
    reg_read(R_TRAIN, v);
    checks++;
    if (v !== 32'h0013_303f) fail($sformatf("TRAIN reads %h after the reset", v));
    reg_read(R_DEV, v);
    if (v !== 32'h1) fail($sformatf("DEV reads %h after the reset", v));
    reg_read(R_IRQ_ENABLE, v);
    if (v !== 32'h0) fail($sformatf("IRQ_ENABLE reads %h after the reset", v));
  endtask

  task automatic reprogram();
    program_cfg(cfg);
    reg_write(R_IRQ_ENABLE, 32'hffff_ffff);
  endtask

  // resets in mid-window, mid-switch and mid-cbt
  task automatic test_reset_window();
    logic [31:0] st;
    mission_cfg();
    cfg.ranks = 2'b11;
    bring_up();
    train_and_check(0, 6'h3f);
    cfg.steps = S_RDEYE;
    cfg.start_ranks = 2'b01;
    snapshot(0);
    reg_write(R_TRAIN, train_word(cfg));
    command(CMD_START);
    wait (tb_trn_top.mc_phyupd_ack === 1'b1);
    cycles($urandom_range(300, 5000));
    unit_reset(4, 1, 1, "reset in a window", 1);
    cycles(20);
    checks++;
    if (tb_trn_top.mc_phyupd_req !== 1'b0) fail("the window request stayed up after the reset");
    check_reset_values();
    reprogram();
    wait_idle(ST_FC_BUSY, 2000, "recovery", 8);

    // refresh runs from the first access on, so the retraining keeps its windows short
    cfg.sweep[STEP_RDEYE].vref_en = 0;
    cfg.sweep[STEP_WREYE].vref_en = 0;
    program_cfg(cfg);
    tb_trn_top.u_mc.refresh_on = 1;
    train_and_check(0, S_RDEYE | S_WREYE, 2'b11);
    traffic_for(4000);
  endtask

  // oscillator stop at the first round after a reset of the unit, inside a round and outside one
  task automatic test_osc_stop_first();
    tb_trn_top.osc_order_check = 1;
    cfg.ranks = 2'b11;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    cfg.osc_en = 1;
    program_tracking();
    osc_round(0, '0, "first tracking round");

    // a reset in the oscillator's run leaves it running in the device
    irq_clear();
    command(CMD_OSC_NOW);
    wait (tb_trn_top.mc_phyupd_ack === 1'b1);
    cycles(int'(cfg.sp[0].guard) + 100);
    unit_reset(4, 0, 0, "reset inside a round");
    check_reset_values();
    reprogram();
    program_tracking();
    wait_idle(ST_FC_BUSY, 2000, "recovery", 8);
    osc_round(0, '0, "first round after a reset inside a round");

    // a reset between rounds leaves every oscillator idle, and the stop must be harmless
    unit_reset(4, 0, 0, "reset between rounds");
    reprogram();
    program_tracking();
    wait_idle(ST_FC_BUSY, 2000, "recovery", 8);
    osc_round(0, '0, "first round after a reset between rounds");
    traffic_for(2000);
  endtask

  task automatic test_reset_switch();
    bit done;
    mission_cfg();
    cfg.ranks = 2'b01;
    bring_up();
    train_and_check(0, 6'h3f);
    train_and_check(1, S_CBT);
    foreach (withdraw_points[i]) begin
      fork
        tb_trn_top.u_mc.switch_to(1, done);
        begin
          wait (tb_trn_top.mc_init_start === 1'b1);
          cycles(withdraw_points[i]);
          // a load cut by the reset is run again, so the codes may move; the outcome is checked after the switch
          unit_reset(3, 0, 0, $sformatf("reset %0d cycles into a switch", withdraw_points[i]), 0, 0);
        end
      join
      wait_idle(ST_FC_BUSY, 4000, "switch after a reset", 8);
      reprogram();
      checks++;
      if (!done) fail($sformatf("switch with a reset after %0d cycles did not complete", withdraw_points[i]));
      if (tb_trn_top.model_sp !== 2'd1) fail($sformatf("pll at %0d after the switch", tb_trn_top.model_sp));
      check_active(1, $sformatf("switch with a reset after %0d cycles", withdraw_points[i]));
      check_kept(1, $sformatf("switch with a reset after %0d cycles", withdraw_points[i]));
      switch_to(0);
      check_active(0, "back at set point 0");
      check_kept(0, $sformatf("back at set point 0 after a reset %0d cycles into a switch", withdraw_points[i]));
      restore(0);
      restore(1);
    end
    traffic_for(2000);
  endtask

  task automatic test_reset_cbt();
    bit done;
    mission_cfg();
    cfg.ranks = 2'b11;
    bring_up();
    train_and_check(0, 6'h3f);
    cfg.steps = S_CBT;
    cfg.target_sp = 1;
    cfg.start_ranks = 2'b01;
    snapshot(0);
    reg_write(R_TRAIN, train_word(cfg));
    command(CMD_START);
    wait (tb_trn_top.model_sp === 2'd1);
    cycles($urandom_range(500, 5000));
    // rank 1 is not in cbt, so the controller's first command goes to it
    unit_reset(4, 1, 1, "reset in cbt of set point 1", 1, 1, 0);
    cycles(20);
    checks++;
    if (tb_trn_top.model_sp !== 2'd1) fail("the pll left set point 1 after a reset in cbt");
    reprogram();

    // software initializes the dram again: first switch to set point 0, dram reset, zq, cbt
    tb_trn_top.dram_reset_n = 0;
    tb_trn_top.u_phy.clear_counts();
    tb_trn_top.u_mc.sp = 1;
    switch_to(0);
    tb_trn_top.u_mc.sp = 0;
    checks++;
    if (tb_trn_top.model_sp !== 2'd0) fail("the pll is not back at set point 0");
    cycles(20);
    tb_trn_top.dram_reset_n = 1;
    cycles(20);
    tb_trn_top.u_mc.zq_init();
    train_and_check(1, S_CBT, 2'b11);
    train_and_check(0, 6'h3f, 2'b11);
    traffic_for(2000);
  endtask

  // reset of the unit alone under traffic, with rounds and read tracking running
  task automatic test_reset_traffic();
    mission_start(2'b11);
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    program_tracking();
    for (int i = 0; i < 6; i++) begin
      cycles($urandom_range(500, 4000));
      unit_reset($urandom_range(2, 20), 0, 0, $sformatf("reset %0d under traffic", i));
      reprogram();
      program_tracking();
    end

    // and once with the bus quiet, so that a controller access is sure to fall in the first cycle
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    unit_reset(4, 1, 0, "reset with a controller access after it");
    reprogram();
    tb_trn_top.u_mc.traffic_on = 1;
    cycles(3000);
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(200);
    check_write_tracking(0, 2, "after the resets");
  endtask

  // controller reset in a window and under traffic
  task automatic test_mc_reset();
    logic [31:0] st;
    mission_start(2'b11);
    command(CMD_OSC_NOW);
    wait (tb_trn_top.mc_phyupd_ack === 1'b1);
    cycles($urandom_range(50, 400));
    @(posedge tb_trn_top.clk);
    tb_trn_top.mc_rst_n <= 0;
    cycles(6);
    tb_trn_top.mc_rst_n <= 1;
    cycles(400);
    irq_status(st);
    checks++;
    if (!st[ERR_WITHDRAW]) fail($sformatf("controller reset in a window: IRQ_STATUS %h, no WITHDRAW", st));
    if (tb_trn_top.mc_phyupd_req !== 1'b0 && tb_trn_top.mc_phyupd_ack !== 1'b1)
      fail("request still up with no acknowledge after the controller reset");
    irq_clear();
    cycles(4000);
    osc_now_and_wait("round after the controller reset");
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    expect_errors('0, "after the controller reset");
  endtask

  // edge targets with several clock periods in the sweep, at every phase against the sweep start
  task automatic test_edges();
    int periods[4] = '{24, 32, 48, 64};
    cfg.ranks = 2'b11;
    mission_cfg();
    bring_up();
    train_and_check(0, S_CBT);
    for (int pass = 0; pass < 3; pass++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int l = 0; l < LANES; l++) begin
            int period;
            period = periods[$urandom_range(3)];
            tb_trn_top.u_phy.set_wl(0, c, r, l, $urandom_range(0, period - 1), period);
            tb_trn_top.u_phy.set_gate_arrival(0, c, r, l, real'($urandom_range(10, 240)) + 0.5);
          end
        end
      end
      cfg.sweep[STEP_WL].edge_zeros = 8'($urandom_range(1, 10));
      cfg.sweep[STEP_WL].edge_offset = 8'($urandom_range(0, 16) - 8);
      cfg.sweep[STEP_GATE].edge_zeros = 8'($urandom_range(1, 10));
      cfg.sweep[STEP_GATE].edge_offset = pass == 2 ? 8'd100 : 8'($urandom_range(0, 8) - 4);
      cfg.sweep[STEP_WL].repeats = 4'(pass + 1);
      program_cfg(cfg);
      train_and_check(0, S_WL | S_GATE);
    end
  endtask

  // vref sweeps of step one: the chosen vref is the reference's, and sits on the model's best
  task automatic test_vref();
    expect_t e;
    cfg.ranks = 2'b01;
    mission_cfg();
    cfg.sweep[STEP_CBT].vref_start = 40;
    cfg.sweep[STEP_CBT].vref_end = 80;
    cfg.sweep[STEP_CBT].vref_step = 1;
    cfg.sweep[STEP_CBT].code_start = 70;
    cfg.sweep[STEP_CBT].code_end = 190;
    cfg.sweep[STEP_RDEYE].vref_start = 80;
    cfg.sweep[STEP_RDEYE].vref_end = 176;
    cfg.sweep[STEP_RDEYE].vref_step = 1;
    cfg.sweep[STEP_WREYE].vref_start = 20;
    cfg.sweep[STEP_WREYE].vref_end = 100;
    cfg.sweep[STEP_WREYE].vref_step = 1;
    bring_up();
    for (int c = 0; c < NUM_CH; c++) begin
      tb_trn_top.u_phy.set_best_vref(trn_phy_pkg::PATH_CA, 0, c, 0, 0, $urandom_range(45, 75));
      tb_trn_top.u_phy.set_best_vref(trn_phy_pkg::PATH_WR, 0, c, 0, 0, $urandom_range(25, 95));
      for (int l = 0; l < LANES; l++)
        tb_trn_top.u_phy.set_best_vref(trn_phy_pkg::PATH_RD, 0, c, 0, l, $urandom_range(85, 170));
    end
    train_and_check(0, 6'h3f);
    for (int c = 0; c < NUM_CH; c++) begin
      tb_codes_t got;
      read_rank(0, c, 0, got);
      $display("ch%0d vref_ca %0d (model best %0d), vref_dq %0d (best %0d), rd_vref %0d/%0d (best %0d/%0d)", c,
               got.vref_ca, tb_trn_top.u_phy.best_vref_ca(0, c, 0), got.vref_dq, tb_trn_top.u_phy.best_vref_dq(0, c, 0),
               got.rd_vref[0], got.rd_vref[1], tb_trn_top.u_phy.best_rd_vref(0, c, 0, 0),
               tb_trn_top.u_phy.best_rd_vref(0, c, 0, 1));
      checks++;
      if (abs_int(int'(got.vref_ca) - tb_trn_top.u_phy.best_vref_ca(0, c, 0)) > 4 ||
          abs_int(int'(got.vref_dq) - tb_trn_top.u_phy.best_vref_dq(0, c, 0)) > 4 ||
          abs_int(int'(got.rd_vref[0]) - tb_trn_top.u_phy.best_rd_vref(0, c, 0, 0)) > 4 ||
          abs_int(int'(got.rd_vref[1]) - tb_trn_top.u_phy.best_rd_vref(0, c, 0, 1)) > 4)
        fail($sformatf("ch%0d: a chosen vref is far from the model's best", c));
    end
    check_eye_regs();
  endtask

  // eye width and vref registers after a start whose last eye step was the write eye of rank 0
  task automatic check_eye_regs();
    logic [31:0] width;
    logic [31:0] vref;
    expect_t e;
    reg_read(R_EYE_WIDTH, width);
    reg_read(R_EYE_VREF, vref);
    for (int c = 0; c < NUM_CH; c++) begin
      e = ref_start(0, c, 0, S_WREYE, trained[0][c][0]);
      for (int l = 0; l < LANES; l++) begin
        checks++;
        if (int'(width[8*(2*c+l)+:8]) != e.width[l] || int'(vref[8*(2*c+l)+:8]) != e.vref[l])
          fail($sformatf("EYE_WIDTH/EYE_VREF of ch%0d lane %0d: %0d/%0d, expected %0d/%0d", c, l,
                         width[8*(2*c+l)+:8], vref[8*(2*c+l)+:8], e.width[l], e.vref[l]));
      end
    end
  endtask

  // a bit passes a re-centring point when the swept code, with rd_dqs at 0, lies in its read eye
  function automatic bit recenter_pass(int s, int c, int r, int l, int b, int code, tb_codes_t stored);
    return model_pass(code, tb_trn_top.u_phy.rd_centre(s, c, r, l, b),
                      tb_trn_top.u_phy.rd_width(s, c, r, l, b, int'(stored.rd_vref[l])));
  endfunction

  // longest run with both edges inside the sweep; a later run replaces it only when strictly longer
  function automatic eye_t counted_eye(bit pass[$], int codes[$], int step);
    eye_t e;
    int first;
    e.found = 0;
    e.width = 0;
    for (int i = 0; i < codes.size(); i++) begin
      int j;
      if (!pass[i] || (i > 0 && pass[i-1])) continue;
      j = i;
      while (j + 1 < codes.size() && pass[j+1]) j++;
      if (i == 0 || j == codes.size() - 1) continue;
      if (!e.found || codes[j] - codes[i] + step > e.width) begin
        e.found = 1;
        e.first = codes[i];
        e.last = codes[j];
        e.width = codes[j] - codes[i] + step;
      end
    end
    if (e.found) e.centre = (e.first + e.last) >> 1;
    return e;
  endfunction

  // Re-centring of one rank on both channels. The read position of each lane comes from a sweep around the
  // tracked codes, swept again to the end of the range when a bit passes at a cut end, and becomes a read offset.
  task automatic ref_recenter(int s, int r, tb_codes_t stored[NUM_CH], tb_codes_t seen[NUM_CH], output int position[NUM_CH][LANES],
                              output bit moved[NUM_CH][LANES], output logic [LANES*NUM_CH-1:0] eye_lanes);
    tb_sweep_t sw;
    int step;
    int lo;
    int hi;
    int codes[$];
    bit cut_lo;
    bit cut_hi;
    sw = cfg.sweep[STEP_RDEYE];
    step = (sw.code_step == 0) ? 1 : int'(sw.code_step);
    lo = 255;
    hi = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        if (int'(seen[c].rd_dqs[l]) < lo) lo = int'(seen[c].rd_dqs[l]);
        for (int b = 0; b < LANE_BITS; b++)
          if (int'(seen[c].rd_dqs[l]) + int'(stored[c].rd_dq[l][b]) > hi) hi = int'(seen[c].rd_dqs[l]) + int'(stored[c].rd_dq[l][b]);
      end
    end
    lo = (lo - int'(cfg.recenter_span) < 0) ? 0 : lo - int'(cfg.recenter_span);
    hi = (hi + int'(cfg.recenter_span) > 255) ? 255 : hi + int'(cfg.recenter_span);
    for (int code = lo; code <= hi; code += step) codes.push_back(code);
    cut_lo = 0;
    cut_hi = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < LANE_BITS; b++) begin
          if (codes[0] > 0 && recenter_pass(s, c, r, l, b, codes[0], stored[c])) cut_lo = 1;
          if (codes[$] < 255 && recenter_pass(s, c, r, l, b, codes[$], stored[c])) cut_hi = 1;
        end
      end
    end
    if (cut_lo || cut_hi) begin
      if (cut_lo) lo = 0;
      if (cut_hi) hi = 255;
      codes.delete();
      for (int code = lo; code <= hi; code += step) codes.push_back(code);
    end
    $display("re-centring rank %0d: sweep %0d to %0d%s", r, lo, hi, (cut_lo || cut_hi) ? ", swept again" : "");
    eye_lanes = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        moved[c][l] = 0;
        position[c][l] = 1 << 30;
        for (int b = 0; b < LANE_BITS; b++) begin
          bit pass[$];
          eye_t e;
          foreach (codes[i]) pass.push_back(recenter_pass(s, c, r, l, b, codes[i], stored[c]));
          e = counted_eye(pass, codes, step);
          if (!e.found || e.width < int'(sw.min_width)) begin
            eye_lanes[2*c+l] = 1;
            continue;
          end
          moved[c][l] = 1;
          if (e.centre - int'(stored[c].rd_dq[l][b]) < position[c][l]) position[c][l] = e.centre - int'(stored[c].rd_dq[l][b]);
        end
      end
    end
  endtask

  // re-centring pass: the trained codes stay, the read DQS code moves by its offset
  task automatic test_recenter(int span);
    logic [LANES*NUM_CH-1:0] eye_lanes;
    logic [NUM_ERR-1:0] errs;
    cfg.recenter_span = 8'(span);
    mission_start(2'b11);
    tb_trn_top.u_mc.traffic_on = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) tb_trn_top.u_phy.set_dqsck_drift(c, r, 0.0);
    end
    cfg.sweep[STEP_RDEYE].vref_en = 0;
    cfg.trk_deadline = 20000;
    program_cfg(cfg);
    cycles(200);
    snapshot(0);
    irq_clear();
    errs = '0;
    begin
      tb_codes_t stored[NUM_CH];
      tb_codes_t seen[NUM_CH][NUM_RANKS];
      int position[NUM_RANKS][NUM_CH][LANES];
      bit moved[NUM_RANKS][NUM_CH][LANES];
      for (int c = 0; c < NUM_CH; c++) for (int r = 0; r < NUM_RANKS; r++) seen[c][r] = port_codes(c, r);
      for (int r = 0; r < NUM_RANKS; r++) begin
        tb_codes_t rank_seen[NUM_CH];
        logic [LANES*NUM_CH-1:0] lanes;
        for (int c = 0; c < NUM_CH; c++) begin
          stored[c] = prior[c][r];
          rank_seen[c] = seen[c][r];
        end
        ref_recenter(0, r, stored, rank_seen, position[r], moved[r], lanes);
        if (lanes != '0) errs[ERR_EYE] = 1;
      end
      command(CMD_RECENTER);
      cycles(100);
      wait_idle(ST_TRK_BUSY, 200000, "re-centring", 64);
      ref_e_known = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          tb_codes_t got;
          tb_codes_t now_seen;
          read_rank(0, c, r, got);
          now_seen = port_codes(c, r);
          checks++;
          if (got !== prior[c][r]) begin
            fail($sformatf("re-centring changed the stored codes of ch%0d rank %0d", c, r));
            show_codes("seen", got);
            show_codes("before", prior[c][r]);
          end
          for (int l = 0; l < LANES; l++) begin
            int want;
            want = moved[r][c][l] ? sat_code(int'(prior[c][r].rd_dqs[l])
                                             + ((position[r][c][l] - int'(prior[c][r].rd_dqs[l]) > 255) ? 255
                                                : (position[r][c][l] - int'(prior[c][r].rd_dqs[l]) < -256) ? -256
                                                : position[r][c][l] - int'(prior[c][r].rd_dqs[l])))
                                  : int'(seen[c][r].rd_dqs[l]);
            if (int'(now_seen.rd_dqs[l]) != want)
              fail($sformatf("re-centring: ch%0d rank %0d lane %0d read DQS code %0d, expected %0d (trained %0d)", c, r,
                             l, now_seen.rd_dqs[l], want, prior[c][r].rd_dqs[l]));
            if (now_seen.rd_dq[l] !== seen[c][r].rd_dq[l] || now_seen.wr_dq[l] !== seen[c][r].wr_dq[l]
                || now_seen.gate[l] !== seen[c][r].gate[l])
              fail($sformatf("re-centring: ch%0d rank %0d lane %0d moved a code other than the read DQS code", c, r, l));
          end
        end
      end
    end
    expect_errors(errs, "re-centring");
    tb_trn_top.u_mc.traffic_on = 1;
    traffic_for(3000);
  endtask

  // backpressure and random delays on every handshake, with switches, rounds and traffic
  task automatic test_random_delays();
    bit done;
    tb_trn_top.u_apb.max_idle = 6;
    tb_trn_top.u_mc.upd_delay_max = 60;
    tb_trn_top.u_mc.upd_release_max = 20;
    tb_trn_top.u_mc.fc_delay_max = 30;
    tb_trn_top.u_mc.traffic_gap = 20;
    cfg.ranks = 2'b11;
    mission_cfg();
    bring_up();
    tb_trn_top.u_phy.set_sample_latency($urandom_range(2, 10));
    tb_trn_top.u_phy.set_pll_cycles($urandom_range(5, 60));
    cfg.sweep[STEP_WL].repeats = 3;
    cfg.sweep[STEP_GATE].repeats = 2;
    cfg.sweep[STEP_RDEYE].repeats = 2;
    program_cfg(cfg);
    train_and_check(0, 6'h3f);
    train_and_check(1, S_CBT);
    switch_to(1);
    train_and_check(1, 6'h3e);
    switch_to(0);
    cfg.osc_en = 1;
    cfg.sp[0].osc_interval = 6;
    cfg.sp[1].osc_interval = 3;
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    cfg.trk_after_switch = 1;
    program_tracking();
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    for (int i = 0; i < 6; i++) begin
      cycles($urandom_range(2000, 6000));
      switch_to(i % 2 == 0 ? 1 : 0);
    end
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(500);
    expect_errors('0, "random delays");
  endtask

  // a tracking window cut by its deadline writes no result
  task automatic test_err_trk_deadline();
    int first;
    tb_codes_t held[NUM_CH][NUM_RANKS];
    logic [31:0] st;
    mission_start(2'b11);
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    set_delay_all(tb_trn_top.u_phy.dqs2dq_ps(0, 0, 0) + 15.0, tb_trn_top.u_phy.dqs2dq_ps(0, 0, 1) + 15.0);
    for (int c = 0; c < NUM_CH; c++) for (int r = 0; r < NUM_RANKS; r++) held[c][r] = port_codes(c, r);
    cfg.trk_deadline = 16'(cfg.sp[0].guard + cfg.sp[0].osc_run / 2);
    reg_write(R_TRK_DEADLINE, {8'd0, cfg.timeout, cfg.trk_deadline});
    irq_clear();
    first = tb_trn_top.u_mc.window_lens.size();
    command(CMD_OSC_NOW);
    cycles(3000);
    irq_status(st);
    checks++;
    if (!st[ERR_DEADLINE]) fail($sformatf("tracking deadline: IRQ_STATUS %h, no DEADLINE", st));
    check_window_end(first, cfg.trk_deadline, "tracking deadline");
    for (int c = 0; c < NUM_CH; c++) for (int r = 0; r < NUM_RANKS; r++)
      if (port_codes(c, r) !== held[c][r]) fail($sformatf("a round cut by its deadline changed ch%0d rank %0d", c, r));
    cfg.trk_deadline = 4096;
    reg_write(R_TRK_DEADLINE, {8'd0, cfg.timeout, cfg.trk_deadline});
    osc_now_and_wait("round after the deadline");
  endtask

  // read tracking with long read bursts, so that steps wait for a gap and read-step windows are needed
  task automatic test_read_windows(real rate, int us);
    int windows;
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    cfg.vote_threshold = 8;
    cfg.gate_threshold = 8;
    cfg.gap_timeout = 48;
    program_tracking();
    tb_trn_top.u_phy.set_gate_window(128, 16, -int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
    irq_clear();
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqsck_drift(c, 0, rate);
    tb_trn_top.u_mc.burst_len = 150;
    tb_trn_top.u_mc.traffic_gap = 0;
    windows = tb_trn_top.u_mc.windows;
    for (int i = 0; i < us / 10; i++) begin
      traffic_for(int'(10000.0 / 1.875));
      check_read_tracking(0, 3, $sformatf("after %0d us of drift in read bursts", 10 * (i + 1)));
    end
    $display("read-step windows: %0d", tb_trn_top.u_mc.windows - windows);
    checks++;
    if (tb_trn_top.u_mc.windows == windows) fail("no read-step window in long read bursts");
    expect_errors('0, "read tracking in bursts");
  endtask

  // register map: reset values, reserved bits, refused and unmapped accesses
  typedef struct {
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           reset;
    logic [31:0]           mask;
  } reg_row_t;

  task automatic test_apb_regs();
    reg_row_t rows[$];
    tb_cfg_t r;
    logic [31:0] v;
    logic [2:0][31:0] sw;
    logic [SP_WORDS-1:0][31:0] spw;
    logic [APB_ADDR_W-1:0] unmapped[$] = '{12'h02c, 12'h058, 12'h070, 12'h090, 12'h10c, 12'h14c, 12'h150, 12'h21c,
                                          12'h23c, 12'h25c, 12'h260, 12'hffc};
    logic [APB_ADDR_W-1:0] read_only[$] = '{R_STATUS, R_EYE_WIDTH, R_EYE_VREF, R_ID, R_OSC_COUNT, 12'h06c};
    r = reset_cfg();
    tb_trn_top.trn_rst_n = 0;
    tb_trn_top.mc_rst_n = 0;
    model_setup();
    cycles(6);
    set_resets(1, 1);
    cycles(2);

    rows.push_back('{R_TRAIN, 32'h0013_303f, 32'h0013_333f});
    rows.push_back('{R_DEV, 32'h0000_0001, 32'h0000_0013});
    rows.push_back('{R_TRK_CTRL, 32'h0000_2000, 32'h0000_ff3f});
    rows.push_back('{R_TRN_DEADLINE, 32'h0100_0000, 32'hffff_ffff});
    rows.push_back('{R_TRK_DEADLINE, 32'h0040_1000, 32'h00ff_ffff});
    rows.push_back('{R_OSC_LIMIT, 32'h0014_0001, 32'h0fff_0fff});
    rows.push_back('{R_VOTE, 32'h0400_1010, 32'hffff_ffff});
    rows.push_back('{R_MR_A, 32'h5a55_5500, 32'hffff_ffff});
    rows.push_back('{R_MR_B, 32'h0015_2a3c, 32'h003f_3fff});
    rows.push_back('{R_LFSR_SEED, 32'h1357_9bdf, 32'hffff_ffff});
    rows.push_back('{R_DEF0, 32'h4040_4040, 32'hffff_ffff});
    rows.push_back('{R_DEF1, 32'h4d80_2040, 32'hffff_ffff});
    rows.push_back('{R_DEF2, 32'h0000_004d, 32'h0000_00ff});
    rows.push_back('{R_IRQ_ENABLE, 32'h0, 32'h0007_03ff});
    rows.push_back('{R_WIN_ADDR, 32'h0, 32'h0000_005f});
    rows.push_back('{R_WIN_DATA_LO, 32'h0, 32'hffff_ffff});
    rows.push_back('{R_WIN_DATA_HI, 32'h0, 32'hffff_ffff});
    for (int s = 0; s < SWEEP_STEPS; s++) begin
      sw = sweep_words(r.sweep[s]);
      rows.push_back('{R_SWEEP + 12'(16 * s), sw[0], 32'h0fff_ffff});
      rows.push_back('{R_SWEEP + 12'(16 * s + 4), sw[1], 32'h80ff_ffff});
      rows.push_back('{R_SWEEP + 12'(16 * s + 8), sw[2], 32'h00ff_ffff});
    end
    for (int p = 0; p < NUM_SP; p++) begin
      spw = sp_words(r.sp[p]);
      for (int w = 0; w < SP_WORDS; w++)
        rows.push_back('{R_SP + 12'(32 * p + 4 * w), spw[w], (w == 4) ? 32'h0001_ffff : (w == 5) ? 32'h00ff_ffff : '1});
    end

    // reset values, then all ones and all zeros through every writable field
    foreach (rows[i]) begin
      reg_read(rows[i].addr, v);
      checks++;
      if (v !== rows[i].reset) fail($sformatf("register %h resets to %h, expected %h", rows[i].addr, v, rows[i].reset));
    end
    foreach (rows[i]) begin
      logic [31:0] ones;
      ones = (rows[i].addr == R_WIN_ADDR) ? 32'hffff_ff9f : 32'hffff_ffff;
      reg_write(rows[i].addr, ones);
      reg_read(rows[i].addr, v);
      if (v !== (ones & rows[i].mask)) fail($sformatf("register %h reads %h after all ones, expected %h", rows[i].addr,
                                                       v, ones & rows[i].mask));
      reg_write(rows[i].addr, 32'h0);
      reg_read(rows[i].addr, v);
      if (v !== 32'h0) fail($sformatf("register %h reads %h after zero", rows[i].addr, v));
    end
    reg_write(R_WIN_ADDR, 32'h0000_0060, 1);
    reg_read(R_ID, v);
    if (v !== TRN_ID) fail($sformatf("ID %h", v));

    // write-only registers read as zero, read-only and unmapped ones refuse writes, unaligned accesses fail
    reg_read(R_CMD, v);
    if (v !== '0) fail($sformatf("CMD reads %h", v));
    reg_read(R_WIN_CMD, v);
    if (v !== '0) fail($sformatf("WIN_CMD reads %h", v));
    foreach (read_only[i]) reg_write(read_only[i], 32'hffff_ffff, 1);
    reg_read(R_ID, v);
    if (v !== TRN_ID) fail("a write to ID changed it");
    foreach (unmapped[i]) begin
      reg_write(unmapped[i], 32'hffff_ffff, 1);
      reg_read(unmapped[i], v, 1);
    end
    reg_read(R_TRAIN + 12'h2, v, 1);
    reg_write(R_TRAIN + 12'h1, 32'h1, 1);
    reg_read(R_TRAIN, v);
    if (v !== 32'h0) fail("an unaligned write changed TRAIN");

    // interrupt status is write-one-to-clear: a refused start sets START
    reg_write(R_TRAIN, train_word(r) | 32'h0000_0300);
    reg_write(R_IRQ_ENABLE, 32'h0000_0020);
    command(CMD_START);
    cycles(4);
    reg_read(R_IRQ_STATUS, v);
    checks++;
    if (v !== 32'h20) fail($sformatf("IRQ_STATUS %h after a start to set point 3", v));
    if (tb_trn_top.irq !== 1'b1) fail("irq low with START set and enabled");
    reg_write(R_IRQ_STATUS, 32'h0);
    reg_read(R_IRQ_STATUS, v);
    if (v !== 32'h20) fail("writing zero cleared IRQ_STATUS");
    reg_write(R_IRQ_STATUS, 32'h20);
    reg_read(R_IRQ_STATUS, v);
    if (v !== 32'h0) fail("writing one did not clear IRQ_STATUS");
    cycles(2);
    if (tb_trn_top.irq !== 1'b0) fail("irq high with IRQ_STATUS clear");
  endtask

  // oscillator rounds at every set point, both channels and ranks, against the ownership budget
  task automatic test_round_budgets();
    int first;
    cfg.ranks = 2'b11;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    for (int s = 1; s < NUM_SP; s++) begin
      train_and_check(s, S_CBT);
      switch_to(s);
      train_and_check(s, 6'h3e);
    end
    cfg.osc_en = 1;
    program_tracking();
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    for (int s = NUM_SP - 1; s >= 0; s--) begin
      if (s != NUM_SP - 1) switch_to(s);
      first = tb_trn_top.u_mc.window_lens.size();
      for (int i = 0; i < 3; i++) begin
        cycles($urandom_range(300, 1500));
        osc_now_and_wait($sformatf("round %0d at set point %0d", i, s));
      end
      check_round_budget(s, first);
    end
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    expect_errors('0, "rounds at every set point");
  endtask

  task automatic run_test(string full_name);
    string name;
    name = (full_name.len() > 4 && full_name.substr(0, 3) == "trn_") ? full_name.substr(4, full_name.len() - 1)
                                                                     : full_name;
    case (name)
      "bringup": test_bringup();
      "apb_regs": test_apb_regs();
      "powerup": test_bringup();
      "train3_r1_x16": test_train3(2'b01, 0);
      "train3_r2_x16": test_train3(2'b11, 0);
      "train3_r1_byte": test_train3(2'b01, 1);
      "train3_r2_byte": test_train3(2'b11, 1);
      "base_ranks": test_base_ranks();
      "osc_drift": test_osc_drift(2'b11, 0, 1.5, 60, 0);
      "osc_drift_byte": test_osc_drift(2'b11, 1, -1.5, 60, 0);
      "two_dies": test_osc_drift(2'b01, 1, 1.0, 60, 1);
      "dqsck_drift": test_dqsck_drift(0.5, 100);
      "osc_rounds": test_osc_rounds();
      "osc_stop_first": test_osc_stop_first();
      "err_eye": test_err_eye();
      "err_edge": test_err_edge();
      "err_timeout": test_err_timeout();
      "err_deadline": test_err_deadline();
      "err_start": test_err_start();
      "err_apb_write": test_err_apb_write();
      "abort": test_abort();
      "cbt_cs_cut": test_cbt_cs_cut();
      "guard_refab": test_guard(1, 0);
      "guard_preab": test_guard(0, 1);
      "guard_both": test_guard(1, 1);
      "sr_round": test_sr_round();
      "withdraw": test_withdraw();
      "fc_withdraw": test_fc_withdraw();
      "reset_window": test_reset_window();
      "reset_switch": test_reset_switch();
      "reset_cbt": test_reset_cbt();
      "reset_traffic": test_reset_traffic();
      "mc_reset": test_mc_reset();
      "edges": test_edges();
      "round_budgets": test_round_budgets();
      "read_windows": test_read_windows(0.8, 60);
      "vref": test_vref();
      "recenter": test_recenter(24);
      "recenter_span8": test_recenter(8);
      "err_trk_deadline": test_err_trk_deadline();
      "random_delays": test_random_delays();
      "idle_dqs2dq": test_idle_dqs2dq();
      "idle_dqsck": test_idle_dqsck();
      "write_gap": test_write_gap();
      "sr_step": test_sr_step();
      "sr_step_narrow": test_sr_step();
      "reset_reads": test_reset_reads();
      "reset_sr": test_reset_sr();
      "clamp": test_clamp();
      "track_accuracy": test_track_accuracy();
      "withdraw_traffic": test_withdraw_traffic(8, 55);
      "gap_writes": test_gap_writes(8, 90);
      "gap_reads": test_gap_reads('{8, 24, 41, 64, 90});
      "gap_base": test_gap_base('{8, 33, 90});
      "osc_switch": test_osc_switch(533, 0, 12);
      "osc_switch_far": test_osc_switch(800, 0, 12);
      "cbt_cut": test_cbt_cut();
      "result_cut": test_result_cut();
      "cut_status_abort": test_cut_status(0);
      "cut_status_deadline": test_cut_status(1);
      "cut_status_withdraw": test_cut_status(2);
      "cut_status_whole": test_cut_status_whole();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
