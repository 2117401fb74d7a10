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

  // the codes the unit drives against those that training left for the set point
  task automatic check_ports_trained(int s, string what);
    rank_codes_t seen;
    rank_codes_t want;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        seen = port_codes(c, r);
        want = trained[s][c][r];
        if (seen.ca !== want.ca || seen.cs !== want.cs || seen.wr_dqs !== want.wr_dqs || seen.gate !== want.gate
            || seen.rd_dqs !== want.rd_dqs || seen.rd_vref !== want.rd_vref || seen.rd_dq !== want.rd_dq
            || seen.wr_dq !== want.wr_dq)
          tb_error($sformatf("%s: ch%0d rank %0d codes at the phy are not the trained codes of set point %0d", what,
                             c, r, s));
      end
    end
  endtask

  // Largest distance of each path's codes from the drifting truth. The write codes are also held to the
  // rounds' arithmetic on the device's last count, within one code for a round caught between its count and
  // its write. Against the eye, the linear K leaves m x (d - d0) / d codes (m the move in codes, d0 the
  // delay at training, d now), which is taken off the write distance before the tolerance applies. The
  // applied sum of word 7 only decides whether the last change was beyond the limit, and
  // check_applied_sum holds it to the codes at the end of the test.
  task automatic check_tracking(int s, int tolerance, string what);
    rank_codes_t got;
    logic [63:0] die;
    logic [63:0] ca_word;
    real worst[3];
    int worst_rounds;
    string path[3] = '{"write", "read", "gate"};
    worst = '{0.0, 0.0, 0.0};
    worst_rounds = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        got = port_codes(c, r);
        win_read(s, c, r, W_DIE, die);
        win_read(s, c, r, W_CA, ca_word);
        for (int l = 0; l < LANES; l++) begin
          real gate;
          int d;
          int count;
          longint target;
          int applied;
          real now_ps;
          real linear;
          d = cfg.byte_mode ? l : 0;
          count = int'(tb_sys.u_phy.osc_value(c, r, d));
          target = (longint'(die[32*l+16+:16]) * longint'(int'(die[32*l+:16]) - count)) >>> 12;

          // a change beyond the limit is discarded, and the codes keep what was applied before
          applied = int'($signed(ca_word[24+16*l+:16]));
          if (target - applied > longint'(cfg.osc_limit) || applied - target > longint'(cfg.osc_limit)) target = applied;
          now_ps = tb_sys.u_phy.dqs2dq_ps(c, r, d);
          linear = abs_real((now_ps - trained_ps[s][c][r][d]) * (now_ps - trained_ps[s][c][r][d])
                            / (now_ps * tb_sys.u_phy.code_delay_ps(s)));
          for (int b = 0; b < LANE_BITS; b++) begin
            real off;
            int want;
            int diff;
            want = int'(trained[s][c][r].wr_dq[l][b]) + int'(target);
            want = want < 0 ? 0 : want > 255 ? 255 : want;
            diff = want - int'(got.wr_dq[l][b]);
            if (diff < 0) diff = -diff;
            if (diff > worst_rounds) worst_rounds = diff;
            off = abs_real(real'(got.wr_dq[l][b]) - tb_sys.u_phy.wr_centre(s, c, r, l, b)) - linear;
            if (off > worst[0]) worst[0] = off;
            off = abs_real(real'(int'(got.rd_dqs[l]) + int'(got.rd_dq[l][b])) - tb_sys.u_phy.rd_centre(s, c, r, l, b));
            if (off > worst[1]) worst[1] = off;
          end
          gate = real'(tb_sys.u_phy.gate_edge(s, c, r, l) + int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
          if (abs_real(real'(got.gate[l]) - gate) > worst[2]) worst[2] = abs_real(real'(got.gate[l]) - gate);
        end
      end
    end
    for (int i = 0; i < 3; i++) figure($sformatf("tracking_%s_%s_sp%0d", path[i], what, s), longint'($ceil(worst[i])),
                                       tolerance);
    figure($sformatf("tracking_rounds_%s_sp%0d", what, s), longint'(worst_rounds), 1);
  endtask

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
    for (int s = 0; s < NUM_SP; s++) set_k(s);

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
    set_k(0);
    cfg.osc_en = 1;
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    cfg.vote_threshold = 8;
    cfg.gate_threshold = 8;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 32;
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

  // write code, oscillator count and base of channel 0 rank 0 lane 0 against the model
  bit show_rounds = $test$plusargs("SHOW_ROUNDS");

  task automatic show_round(string what);
    logic [31:0] count;
    logic [63:0] die;
    trn_read(R_OSC_COUNT, count);
    win_read(0, 0, 0, W_DIE, die);
    $display("%0d: %s: wr_dq %0d, centre %0.1f, count %0d, base %0d, k %0d, device count %0d", cycle, what,
             tb_sys.phy_wr_dq_code[0][0][0][0], tb_sys.u_phy.wr_centre(0, 0, 0, 0, 0), count[15:0], die[15:0],
             die[31:16], tb_sys.u_phy.osc_value(0, 0, 0));
  endtask

  // with the rounds stopped, every write code of a set point is its trained value plus the lane's applied sum
  task automatic check_applied_sum(int s, string what);
    rank_codes_t got;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        read_rank(s, c, r, got);
        for (int l = 0; l < LANES; l++) begin
          for (int b = 0; b < LANE_BITS; b++) begin
            int want;
            want = int'(trained[s][c][r].wr_dq[l][b]) + int'($signed(got.osc_applied[l]));
            if (want < 0) want = 0;
            if (want > 255) want = 255;
            if (int'(got.wr_dq[l][b]) != want)
              tb_error($sformatf("%s: sp%0d ch%0d rank %0d lane %0d bit %0d write code %0d, trained %0d plus applied %0d",
                                 what, s, c, r, l, b, got.wr_dq[l][b], trained[s][c][r].wr_dq[l][b],
                                 $signed(got.osc_applied[l])));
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
    power_up();
    train_and_check(0, 6'h3f);
    tracking_on(8);
    trn_write(R_IRQ_STATUS, 32'hffff_ffff);
    enable_traffic();
    prefill(TRAFFIC_BASE, TRAFFIC_SPAN / 4);
    first = tb_sys.win_len.size();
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
    if (!st[IRQ_EV0+EV_ROUND]) tb_error("no oscillator round ended");
    round_budgets(first, "drift");
    rounds_off();
    check_applied_sum(0, "after the drift");
    if (ref_model.bytes_checked == 0) tb_error("no read data was checked");
  endtask

  // reset of the unit alone under traffic, with an access on both buses in the first cycle after it
  task automatic test_sys_trn_reset();
    logic [31:0] data;
    bit err;
    rank_codes_t kept[NUM_CH][NUM_RANKS];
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
      int polls;
      polls = 0;
      do begin
        cycles(64);
        trn_read(R_IRQ_STATUS, st);
        polls++;
      end while (!st[IRQ_EV0+EV_ROUND] && polls < 200);
      if (!st[IRQ_EV0+EV_ROUND]) tb_error("no oscillator round ended after the resets of the unit");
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
    for (int s = 0; s < NUM_SP; s++) check_applied_sum(s, "after the random phases");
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
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
