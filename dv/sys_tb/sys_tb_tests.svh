  localparam logic [AXI_ADDR_W-1:0] TRAFFIC_BASE = 34'h0020_0000;
  localparam longint TRAFFIC_SPAN = 65536;

  longint idle_switch[NUM_SP][NUM_SP];

  task automatic traffic_for(int n, int max_open = 48);
    background(TRAFFIC_BASE, TRAFFIC_SPAN, max_open);
    cycles(n);
    background_stop();
  endtask

  task automatic check_active(int s, string what);
    logic [31:0] st;
    trn_read(R_STATUS, st);
    if (int'(st[9:8]) != s) tb_error($sformatf("%s: unit ACTIVE_SP %0d, expected %0d", what, st[9:8], s));
    if (int'(tb_sys.clock_sp) != s) tb_error($sformatf("%s: clock at set point %0d, expected %0d", what,
                                                       tb_sys.clock_sp, s));
  endtask

  // The codes the unit drives against those that training left for the set point, with the write offsets of
  // the reference. Read and gate offsets are zero while their loops have never run.
  task automatic check_ports_trained(int s, string what);
    tb_codes_t seen;
    tb_codes_t want;
    take_counts();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        seen = port_codes(c, r);
        want = trained[s][c][r];
        for (int l = 0; l < LANES; l++) for (int b = 0; b < LANE_BITS; b++) want.wr_dq[l][b] = 8'(want_wr_dq(s, c, r, l, b));
        if (seen.ca !== want.ca || seen.cs !== want.cs || seen.wr_dqs !== want.wr_dqs || seen.gate !== want.gate
            || seen.rd_dqs !== want.rd_dqs || seen.rd_vref !== want.rd_vref || seen.rd_dq !== want.rd_dq
            || seen.wr_dq !== want.wr_dq)
          tb_error($sformatf("%s: ch%0d rank %0d codes at the phy are not the trained codes of set point %0d", what,
                             c, r, s));
      end
    end
  endtask

  // Largest distance of each path's codes from the drifting truth. The write codes are also held to the
  // reference offsets from the device's counts, within one code for a round caught between its count and its
  // offset. Against the eye, the drift since the die's last count is taken off the write distance.
  real worst_after_rounds[3] = '{0.0, 0.0, 0.0};
  real worst_after_switch[3] = '{0.0, 0.0, 0.0};
  string worst_lane;

  function automatic real drift_since_round(int s, int c, int r, int l);
    return abs_real(tb_sys.u_phy.dqs2dq_ps(c, r, cfg.byte_mode ? l : 0) - round_ps[c][r][l])
           / tb_sys.u_phy.code_delay_ps(s);
  endfunction

  // distances of the write, read and gate codes of every rank from the truth
  function automatic void code_distances(int s, output real worst[3], output int worst_rounds);
    tb_codes_t got;
    worst = '{0.0, 0.0, 0.0};
    worst_rounds = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        got = port_codes(c, r);
        for (int l = 0; l < LANES; l++) begin
          real gate;
          real since;
          since = drift_since_round(s, c, r, l);
          for (int b = 0; b < LANE_BITS; b++) begin
            real off;
            int diff;
            diff = abs_int(want_wr_dq(s, c, r, l, b) - int'(got.wr_dq[l][b]));
            if (diff > worst_rounds) begin
              worst_rounds = diff;
              worst_lane = $sformatf("sp%0d ch%0d rank %0d lane %0d bit %0d: code %0d, trained %0d, offset %0d, D %0d, d0 %0d",
                                     s, c, r, l, b, got.wr_dq[l][b], trained[s][c][r].wr_dq[l][b], ref_in_use[c][r][l],
                                     ref_d[c][r][l], ref_d0[s][c][r][l]);
            end
            off = abs_real(real'(got.wr_dq[l][b]) - tb_sys.u_phy.wr_centre(s, c, r, l, b)) - since;
            if (off > worst[0]) worst[0] = off;
            off = abs_real(real'(int'(got.rd_dqs[l]) + int'(got.rd_dq[l][b])) - tb_sys.u_phy.rd_centre(s, c, r, l, b));
            if (off > worst[1]) worst[1] = off;
          end
          gate = real'(tb_sys.u_phy.gate_edge(s, c, r, l) + int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
          if (abs_real(real'(got.gate[l]) - gate) > worst[2]) worst[2] = abs_real(real'(got.gate[l]) - gate);
        end
      end
    end
  endfunction

  task automatic check_tracking(int s, int tolerance, string what);
    real worst[3];
    int worst_rounds;
    string path[3] = '{"write", "read", "gate"};
    if (cfg.osc_en && cfg.sp[s].osc_interval != 0) wait_round(what);
    take_counts();
    code_distances(s, worst, worst_rounds);
    for (int i = 0; i < 3; i++) begin
      figure($sformatf("tracking_%s_%s_sp%0d", path[i], what, s), longint'($ceil(worst[i])), tolerance);
      if (worst[i] > worst_after_rounds[i]) worst_after_rounds[i] = worst[i];
    end
    if (worst_rounds > 1) $display("worst write code against the reference, %s", worst_lane);
    figure($sformatf("tracking_rounds_%s_sp%0d", what, s), longint'(worst_rounds), 1);
    figure($sformatf("write_accuracy_%s_sp%0d", what, s), longint'($ceil(worst[0] - 0.001)),
           (cfg.osc_threshold == 0 ? 1 : longint'(cfg.osc_threshold)) + 1);
  endtask

  // Tracked codes at the first mission write and read after a switch to s. The write codes count against the
  // threshold plus one, less the drift since the last count. Read and gate distances are only measured.
  task automatic switch_accuracy(int s, string what);
    real worst[3];
    int worst_rounds;
    longint limit;
    while (tb_sys.mc_init_start !== 1'b1) @(posedge tb_sys.clk);
    while (tb_sys.mc_init_complete !== 1'b0) @(posedge tb_sys.clk);
    while (tb_sys.mc_init_complete !== 1'b1) @(posedge tb_sys.clk);
    limit = cycle + 20000;
    while (!(tb_sys.mc_cmd_valid[0] && tb_sys.mc_cmd[0] inside {CMD_WR, CMD_MWR})
           && !(tb_sys.mc_cmd_valid[1] && tb_sys.mc_cmd[1] inside {CMD_WR, CMD_MWR}) && cycle < limit)
      @(posedge tb_sys.clk);
    if (cycle >= limit) return;
    load_offsets(s);
    take_counts();
    code_distances(s, worst, worst_rounds);
    if (worst_rounds > 1) $display("worst write code against the reference, %s", worst_lane);
    figure($sformatf("switch_write_%s_sp%0d", what, s), longint'($ceil(worst[0] - 0.001)),
           (cfg.osc_threshold == 0 ? 1 : longint'(cfg.osc_threshold)) + 1);
    if (worst[0] > worst_after_switch[0]) worst_after_switch[0] = worst[0];
    while (!(tb_sys.mc_cmd_valid[0] && tb_sys.mc_cmd[0] == CMD_RD) && !(tb_sys.mc_cmd_valid[1] && tb_sys.mc_cmd[1] == CMD_RD)
           && cycle < limit)
      @(posedge tb_sys.clk);
    code_distances(s, worst, worst_rounds);
    for (int i = 1; i < 3; i++) if (worst[i] > worst_after_switch[i]) worst_after_switch[i] = worst[i];
    $display("MEASURE switch_accuracy_%s_sp%0d write %0.2f read %0.2f gate %0.2f codes", what, s, worst[0], worst[1],
             worst[2]);
  endtask

  function automatic void report_accuracy();
    $display("MEASURE tracking_worst_after_rounds write %0.2f read %0.2f gate %0.2f codes", worst_after_rounds[0],
             worst_after_rounds[1], worst_after_rounds[2]);
    $display("MEASURE tracking_worst_after_switch write %0.2f read %0.2f gate %0.2f codes", worst_after_switch[0],
             worst_after_switch[1], worst_after_switch[2]);
  endfunction

  // training of the three set points as the programming sequence orders it, each result in the switch scripts
  task automatic train_three();
    longint duration;
    bit abort;
    train_and_check(0, 6'h3f);
    for (int s = 1; s < NUM_SP; s++) begin
      train_and_check(s, 6'h01);
      check_active(0, $sformatf("after CBT of set point %0d", s));
    end
    for (int s = 1; s < NUM_SP; s++) begin
      load_switch_script(s);
      switch_to(s, duration, abort);
      check_active(s, $sformatf("switch to set point %0d", s));
      train_and_check(s, 6'h3e);
      load_switch_script(s);
    end
    load_switch_script(0);
    switch_to(0, duration, abort);
    check_active(0, "switch back to set point 0");
    check_ports_trained(0, "set point 0 after training");
  endtask

  // switches between every pair, first idle and then under traffic
  task automatic switch_round(string tag, bit under_traffic);
    int order[6] = '{1, 2, 0, 2, 1, 0};
    int from;
    longint duration;
    bit abort;
    from = active_sp;
    foreach (order[i]) begin
      if (under_traffic) begin
        switch_blackout(order[i], idle_switch[from][order[i]],
                        $sformatf("switch_blackout_%s_%0d_to_%0d", tag, from, order[i]));
      end else begin
        switch_to(order[i], duration, abort);
        idle_switch[from][order[i]] = duration;
        $display("MEASURE switch_idle_%0d_to_%0d %0d cycles", from, order[i], duration);
      end
      check_active(order[i], $sformatf("switch %0d to %0d", from, order[i]));
      if (!cfg.osc_en && !cfg.rd_en && !cfg.gate_en) check_ports_trained(order[i], $sformatf("switch %0d to %0d", from,
                                                                                             order[i]));
      from = order[i];
      cycles(1500);
    end
  endtask

  // power-up, set point 0 trained in every step, then traffic from all three ports
  task automatic test_sys_bringup();
    power_up();
    train_and_check(0, 6'h3f);
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN / 4);
    traffic_for(30000);

    if (ref_model.bytes_checked == 0) tb_error("no read data was checked");
  endtask

  // three set points trained, their vrefs in the switch scripts, traffic across switches
  task automatic test_sys_train3();
    power_up();
    train_three();

    // the switch script back to set point 0 wrote its trained vrefs
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        if (tb_sys.u_phy.mr_value(c, r, tb_sys.fsp_op[c][r], 12) !== mr12[0][c][r]
            || tb_sys.u_phy.mr_value(c, r, tb_sys.fsp_op[c][r], 14) !== mr14[0][c][r])
          tb_error($sformatf("ch%0d rank %0d: MR12 %h and MR14 %h in force, trained %h and %h", c, r,
                             tb_sys.u_phy.mr_value(c, r, tb_sys.fsp_op[c][r], 12),
                             tb_sys.u_phy.mr_value(c, r, tb_sys.fsp_op[c][r], 14), mr12[0][c][r], mr14[0][c][r]));
      end
    end
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN / 4);
    switch_round("idle", 0);
    background(TRAFFIC_BASE, TRAFFIC_SPAN, 48);
    cycles(2000);
    switch_round("traffic", 1);
    background_stop();

    if (ref_model.bytes_checked == 0) tb_error("no read data was checked");
  endtask

  // tracking set-up after training of set point 0
  task automatic tracking_on(int interval);
    cfg.osc_en = 1;
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    cfg.vote_threshold = 8;
    cfg.gate_threshold = 8;
    cfg.osc_threshold = 1;
    cfg.osc_limit = DELTA_W'(int'(32.0 * tb_sys.u_phy.code_delay_ps(0) + 0.5));
    cfg.gap_timeout = 1024;
    for (int s = 0; s < NUM_SP; s++) cfg.sp[s].osc_interval = 16'(interval);
    tb_sys.u_phy.set_gate_window(128, 16, -int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
    program_tracking(cfg);
  endtask

  task automatic drift_all(real dqs2dq_rate, real dqsck_rate);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int d = 0; d < DIES; d++) tb_sys.u_phy.set_dqs2dq_drift(c, r, d, dqs2dq_rate);
        tb_sys.u_phy.set_dqsck_drift(c, r, dqsck_rate);
      end
    end
  endtask

  // write code, oscillator count and reference delays of channel 0 rank 0 lane 0 against the model
  bit show_rounds = $test$plusargs("SHOW_ROUNDS");

  task automatic show_round(string what);
    logic [31:0] count;
    take_counts();
    trn_read(R_OSC_COUNT, count);
    $display("%0d: %s: wr_dq %0d, centre %0.1f, count %0d, device count %0d, D %0d, d0 %0d, offset %0d", cycle, what,
             tb_sys.phy_wr_dq_code[0][0][0][0], tb_sys.u_phy.wr_centre(active_sp, 0, 0, 0, 0), count[15:0],
             tb_sys.u_phy.osc_value(0, 0, 0), ref_d[0][0][0], ref_d0[active_sp][0][0][0], ref_in_use[0][0][0]);
  endtask

  // Tracking never rewrites a trained code, so the store still holds what training left, and the active set
  // point drives its trained write codes plus the reference offsets.
  task automatic check_codes_kept(int s, string what);
    tb_codes_t got;
    tb_codes_t seen;
    take_counts();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        read_rank(s, c, r, got);
        if (got.ca !== trained[s][c][r].ca || got.cs !== trained[s][c][r].cs || got.wr_dqs !== trained[s][c][r].wr_dqs
            || got.gate !== trained[s][c][r].gate || got.rd_dqs !== trained[s][c][r].rd_dqs
            || got.rd_vref !== trained[s][c][r].rd_vref || got.rd_dq !== trained[s][c][r].rd_dq
            || got.wr_dq !== trained[s][c][r].wr_dq)
          tb_error($sformatf("%s: sp%0d ch%0d rank %0d trained codes in the store changed", what, s, c, r));
        if (s != active_sp) continue;
        seen = port_codes(c, r);
        for (int l = 0; l < LANES; l++) begin
          for (int b = 0; b < LANE_BITS; b++) begin
            if (int'(seen.wr_dq[l][b]) != want_wr_dq(s, c, r, l, b))
              tb_error($sformatf("%s: sp%0d ch%0d rank %0d lane %0d bit %0d write code %0d, trained %0d plus offset %0d",
                                 what, s, c, r, l, b, seen.wr_dq[l][b], trained[s][c][r].wr_dq[l][b],
                                 ref_in_use[c][r][l]));
          end
        end
      end
    end
  endtask

  task automatic rounds_off();
    cfg.osc_en = 0;
    program_tracking(cfg);
    trn_wait_low(ST_TRK_BUSY, 20000, "last tracking window", 16);
  endtask

  // drift of tDQS2DQ, then tDQSCK, then both, under traffic with tracking
  task automatic test_sys_drift();
    real rates[3][2] = '{'{2.0, 0.0}, '{0.0, 1.0}, '{-1.5, -0.8}};
    string names[3] = '{"dqs2dq", "dqsck", "both"};
    logic [31:0] st;
    int first;
    int rounds_before;
    power_up();
    train_and_check(0, 6'h3f);
    tracking_on(8);
    trn_write(R_IRQ_STATUS, 32'hffff_ffff);
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN / 4);
    first = tb_sys.win_len.size();
    rounds_before = rounds_ended;
    foreach (rates[p]) begin
      real start_wr;
      real start_rd;
      start_wr = tb_sys.u_phy.wr_centre(0, 0, 0, 0, 0);
      start_rd = tb_sys.u_phy.rd_centre(0, 0, 0, 0, 0);
      drift_all(rates[p][0], rates[p][1]);
      background(TRAFFIC_BASE, TRAFFIC_SPAN, 48);
      for (int i = 0; i < 12; i++) begin
        cycles(2000);
        if (show_rounds) show_round(names[p]);
      end
      drift_all(0.0, 0.0);
      cycles(6000);
      background_stop();
      $display("MEASURE drift_%s write centre moved %0.1f codes, read centre %0.1f codes", names[p],
               tb_sys.u_phy.wr_centre(0, 0, 0, 0, 0) - start_wr, tb_sys.u_phy.rd_centre(0, 0, 0, 0, 0) - start_rd);
      check_tracking(0, 3, names[p]);
    end
    trn_read(R_IRQ_STATUS, st);
    if (st[NUM_ERR-1:0] !== '0) tb_error($sformatf("tracking raised errors: IRQ_STATUS %h", st));
    if (rounds_ended == rounds_before) tb_error("no oscillator round ended");
    round_budgets(first, "drift");
    rounds_off();
    check_codes_kept(0, "after the drift");
    report_accuracy();
    if (ref_model.bytes_checked == 0) tb_error("no read data was checked");
  endtask

  // reset of the unit alone under traffic, with an access on both buses in the first cycle after it
  task automatic test_sys_trn_reset();
    logic [31:0] data;
    bit err;
    tb_codes_t kept[NUM_CH][NUM_RANKS];
    fly_tb_txn probe;
    int first_fc;
    power_up();
    train_and_check(0, 6'h3f);
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN / 4);
    for (int c = 0; c < NUM_CH; c++) for (int r = 0; r < NUM_RANKS; r++) kept[c][r] = port_codes(c, r);
    background(TRAFFIC_BASE, TRAFFIC_SPAN, 48);
    for (int round = 0; round < 5; round++) begin
      cycles(3000 + 777 * round);
      first_fc = tb_sys.fc_own.size();

      // the last two resets fall inside an oscillator round, in its run and at its mode-register reads
      if (round >= 3) begin
        cfg.osc_en = 1;
        program_tracking(cfg);
        trn_command(CMD_OSC_NOW);
        while (tb_sys.mc_phyupd_ack !== 1'b1) @(posedge tb_sys.clk);
        repeat (round == 3 ? 300 : 712) @(posedge tb_sys.clk);
        cfg.osc_en = 0;
      end
      note($sformatf("unit reset %0d", round));
      @(posedge tb_sys.clk);
      tb_sys.trn_rst_n <= 0;
      repeat (2 + 5 * round) @(posedge tb_sys.clk);

      // the setup phase falls in the last cycle of reset, so the access phase is the first cycle after it
      fork
        tb_sys.u_trn_apb.access(0, R_ID, '0, data, err);
        begin
          @(posedge tb_sys.clk);
          tb_sys.trn_rst_n <= 1;
          probe = fly_tb_txn::create(round % NUM_PORTS, 0, TRAFFIC_BASE + AXI_ADDR_W'(64 * round), 0, 4, BURST_INCR,
                                     13, 0);
          ar_req[probe.port].push_front(probe);
          sent++;
        end
      join
      if (err || data !== TRN_ID || tb_sys.u_trn_apb.waits != 0)
        tb_error($sformatf("APB read of ID with its access phase in the first cycle after reset: %h, pslverr %0d, %0d waits",
                           data, err, tb_sys.u_trn_apb.waits));
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (port_codes(c, r) !== kept[c][r]) tb_error($sformatf("ch%0d rank %0d codes changed by the reset", c, r));
        end
      end
      while (tb_sys.mc_init_complete !== 1'b1) @(posedge tb_sys.clk);
      if (tb_sys.fc_own.size() != first_fc) tb_error("the recovery ran a frequency change with no request");
      program_trn(cfg);
      trn_write(R_IRQ_ENABLE, IRQ_ROUND);
      for (int i = 0; i < 20000 && !probe.done; i++) @(posedge tb_sys.clk);
      if (!probe.done) tb_error("the AXI read sent in the first cycle after the reset has not completed");
    end
    background_stop();
    check_ports_trained(0, "after the resets of the unit");

    // the first round after the last reset begins with a stop, whether that reset left the oscillator running or not
    trn_write(R_IRQ_STATUS, 32'hffff_ffff);
    cfg.osc_en = 1;
    program_tracking(cfg);
    trn_command(CMD_OSC_NOW);
    begin
      logic [31:0] st;
      wait_round("round after the resets of the unit");
      trn_read(R_IRQ_STATUS, st);
      if (st[NUM_ERR-1:0] !== '0) tb_error($sformatf("round after the resets raised errors: IRQ_STATUS %h", st));
    end
    cfg.osc_en = 0;
    program_tracking(cfg);
    check_ports_trained(0, "after the round that follows the resets");
    if (ref_model.bytes_checked == 0) tb_error("no read data was checked");
  endtask

  // reset of the controller alone while the unit tracks, then initialization again and traffic
  task automatic test_sys_mc_reset();
    logic [31:0] st;
    int windows;
    power_up();
    train_and_check(0, 6'h3f);
    tracking_on(4);
    trn_write(R_IRQ_STATUS, 32'hffff_ffff);
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN / 4);
    background(TRAFFIC_BASE, TRAFFIC_SPAN, 48);
    cycles(4000);

    // reset inside a tracking window, which withdraws its acknowledge
    while (tb_sys.mc_phyupd_ack !== 1'b1) @(posedge tb_sys.clk);
    repeat (40) @(posedge tb_sys.clk);
    note("controller reset inside a tracking window");
    bg_run = 0;
    tb_sys.rst_n <= 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ar_req[p].delete();
      aw_req[p].delete();
    end
    repeat (2) @(posedge tb_sys.clk);
    for (int i = 0; i < 200; i++) begin
      @(posedge tb_sys.clk);
      if (tb_sys.mc_phyupd_req !== 1'b0) tb_error("mc_phyupd_req high while the controller is in reset");
    end
    while (bg_active) @(posedge tb_sys.clk);
    ref_model.reset();
    ref_model.reads_done = 0;
    ref_model.writes_done = 0;
    sent = 0;
    trn_read(R_IRQ_STATUS, st);
    if (!st[ERR_WITHDRAW]) tb_error($sformatf("no WITHDRAW after the controller reset in a window: IRQ_STATUS %h", st));
    trn_write(R_IRQ_STATUS, 32'hffff_ffff);

    // initialization again, with the unit untouched
    map_cfg_reset();
    for (int sp = 0; sp < NUM_SP; sp++) tim_bank[sp] = profile(0);
    active_sp = 0;
    tb_sys.rst_n <= 1;
    cycles(4);
    windows = tb_sys.win_len.size();

    // the controller holds the unit's request until its initialization script has run
    fork
      begin
        while (tb_sys.dram_reset_n !== 1'b1) begin
          @(posedge tb_sys.clk);
          if (tb_sys.mc_phyupd_ack === 1'b1) tb_error("PHY update acknowledged before the initialization script ran");
        end
      end
    join_none
    mc_init();
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN / 4);
    traffic_for(20000);
    if (tb_sys.win_len.size() == windows) tb_error("no tracking window after the controller came back");
    trn_read(R_IRQ_STATUS, st);
    if (st[NUM_ERR-1:0] !== '0) tb_error($sformatf("errors after the controller came back: IRQ_STATUS %h", st));
    round_budgets(windows, "after_reset");
    if (ref_model.bytes_checked == 0) tb_error("no read data was checked");
  endtask

  // random drift, traffic and switch times over three trained set points
  task automatic test_sys_random();
    logic [31:0] st;
    int first;
    power_up();
    train_three();
    tracking_on($urandom_range(4, 16));
    cfg.trk_after_switch = 1;
    program_tracking(cfg);
    trn_write(R_IRQ_STATUS, 32'hffff_ffff);
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN / 4);
    first = tb_sys.win_len.size();
    for (int phase = 0; phase < 6; phase++) begin
      real wr_rate;
      real ck_rate;
      int target;
      longint duration;
      bit abort;
      wr_rate = real'($urandom_range(0, 40)) / 10.0 - 2.0;
      ck_rate = real'($urandom_range(0, 20)) / 10.0 - 1.0;
      drift_all(wr_rate, ck_rate);
      $display("phase %0d: tDQS2DQ %0.1f ps/us, tDQSCK %0.1f ps/us", phase, wr_rate, ck_rate);
      background(TRAFFIC_BASE, TRAFFIC_SPAN, $urandom_range(8, 64));
      cycles($urandom_range(2000, 12000));
      do target = $urandom_range(0, NUM_SP - 1); while (target == active_sp);
      fork
        switch_accuracy(target, $sformatf("phase%0d", phase));
      join_none
      switch_to(target, duration, abort);
      cycles($urandom_range(2000, 8000));
      drift_all(0.0, 0.0);
      cycles(4000);
      background_stop();
      check_tracking(active_sp, 3, $sformatf("phase%0d", phase));
    end
    trn_read(R_IRQ_STATUS, st);
    if (st[NUM_ERR-1:0] !== '0) tb_error($sformatf("tracking raised errors: IRQ_STATUS %h", st));
    round_budgets(first, "random");
    switch_budgets(0, "random");
    rounds_off();
    for (int s = 0; s < NUM_SP; s++) check_codes_kept(s, "after the random phases");
    report_accuracy();
    if (ref_model.bytes_checked == 0) tb_error("no read data was checked");
  endtask

  // 256-byte writes from all three ports in address order until stopped
  task automatic write_stream(logic [AXI_ADDR_W-1:0] base, longint span, int max_open);
    bg_run = 1;
    bg_active = 1;
    fork
      begin
        longint offset;
        offset = 0;
        while (bg_run) begin
          send(fly_tb_txn::create(int'((offset / 256) % NUM_PORTS), 1, base + AXI_ADDR_W'(offset), 15, 4, BURST_INCR, 0,
                                  0));
          offset = (offset + 256) % span;
          while (bg_run && sent - completed() >= max_open) @(posedge tb_sys.clk);
        end
        bg_active = 0;
      end
    join_none
  endtask

  task automatic read_back(logic [AXI_ADDR_W-1:0] base, longint span);
    for (longint a = 0; a < span; a += 256) begin
      send(fly_tb_txn::create(int'((a / 256) % NUM_PORTS), 0, base + AXI_ADDR_W'(a), 15, 4, BURST_INCR, 1, 0));
      while (sent - completed() >= 48) @(posedge tb_sys.clk);
    end
    wait_done();
  endtask

  // the next ROUND event, with the write gap that applies its offsets
  task automatic wait_round(string what);
    int ended;
    longint limit;
    ended = rounds_ended;
    limit = cycle + 20000;
    while ((rounds_ended == ended || rounds_applied < rounds_seen) && cycle < limit) @(posedge tb_sys.clk);
    if (rounds_ended == ended) tb_error($sformatf("%s: no oscillator round ended", what));
    else if (rounds_applied < rounds_seen) tb_error($sformatf("%s: no write gap after the round", what));
  endtask

  // Rounds whose write offset passes the threshold while the controller streams writes. Every other round is
  // followed at once by a switch, so that its offset may still wait for a write gap when the change starts.
  task automatic test_sys_wr_offset();
    real moves[8] = '{3.0, 2.5, 1.0, -3.0, 4.0, -2.5, -1.0, -4.0};
    logic [31:0] st;
    int first;
    int pending_at_switch;
    int offset_due;
    int offsets_before[NUM_CH][NUM_RANKS][LANES];
    power_up();
    train_three();
    tracking_on(0);
    cfg.rd_en = 0;
    cfg.gate_en = 0;
    cfg.osc_threshold = 2;
    cfg.gap_timeout = 4096;
    program_tracking(cfg);
    trn_write(R_IRQ_STATUS, 32'hffff_ffff);
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN);
    first = tb_sys.win_len.size();
    pending_at_switch = 0;
    offset_due = 0;
    foreach (moves[i]) begin
      real move_ps;
      int changes;
      move_ps = moves[i] * tb_sys.u_phy.code_delay_ps(active_sp);
      for (int c = 0; c < NUM_CH; c++)
        for (int r = 0; r < NUM_RANKS; r++)
          for (int d = 0; d < DIES; d++) tb_sys.u_phy.set_dqs2dq(c, r, d, tb_sys.u_phy.dqs2dq_ps(c, r, d) + move_ps);
      note($sformatf("tDQS2DQ moved by %0.1f codes at set point %0d", moves[i], active_sp));
      write_stream(TRAFFIC_BASE, TRAFFIC_SPAN, 48);
      cycles(400);
      take_counts();
      offsets_before = ref_in_use;
      changes = tb_sys.wr_code_changes;
      trn_command(CMD_OSC_NOW);
      wait_round($sformatf("move %0d", i));

      // the switch counts as taken over a pending offset when the round moved the offset and no code changed yet
      if (i % 2 == 1) begin
        int target;
        longint duration;
        bit abort;
        target = (active_sp + 1) % NUM_SP;
        fork
          switch_accuracy(target, $sformatf("move%0d", i));
        join_none
        fork
          begin
            while (tb_sys.mc_init_start !== 1'b1) @(posedge tb_sys.clk);
            take_counts();
            if (ref_in_use != offsets_before) begin
              offset_due++;
              if (tb_sys.wr_code_changes == changes) pending_at_switch++;
            end
          end
        join_none
        switch_to(target, duration, abort);
      end
      cycles(3000);
      background_stop();
      cycles(200);
      check_codes_kept(active_sp, $sformatf("move %0d", i));
      check_tracking(active_sp, 3, $sformatf("move%0d", i));
      read_back(TRAFFIC_BASE, TRAFFIC_SPAN);
    end
    $display("MEASURE wr_offset_mission_changes %0d, switches over a pending offset %0d of %0d with an offset due",
             tb_sys.wr_code_changes, pending_at_switch, offset_due);
    if (tb_sys.wr_code_changes == 0) tb_error("no write offset was applied while the controller owned the bus");
    trn_read(R_IRQ_STATUS, st);
    if (st[NUM_ERR-1:0] !== '0) tb_error($sformatf("tracking raised errors: IRQ_STATUS %h", st));
    round_budgets(first, "wr_offset");
    switch_budgets(0, "wr_offset");
    report_accuracy();
    if (ref_model.bytes_checked == 0) tb_error("no read data was checked");
  endtask

  task automatic run_test(string name);
    case (name)
      "sys_bringup": test_sys_bringup();
      "sys_train3": test_sys_train3();
      "sys_drift": test_sys_drift();
      "sys_trn_reset": test_sys_trn_reset();
      "sys_mc_reset": test_sys_mc_reset();
      "sys_random": test_sys_random();
      "sys_wr_offset": test_sys_wr_offset();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
