  int set_point_pairs[6][2] = '{'{0, 1}, '{1, 2}, '{2, 0}, '{0, 2}, '{2, 1}, '{1, 0}};

  // all three set points trained, set point 0 active
  task automatic train_three();
    train_and_check(0, 6'h3f);
    for (int s = 1; s < NUM_SP; s++) begin
      train_and_check(s, S_CBT);
      switch_to(s);
      train_and_check(s, 6'h3e);
    end
    switch_to(0);
  endtask

  function automatic real period_ns(int s);
    return real'(fly_tb_pkg::PERIOD_PS[s]) / 1000.0;
  endfunction

  function automatic int us_cycles(int s, real us);
    return int'(us * 1000.0 / period_ns(s));
  endfunction

  task automatic wait_rounds_idle();
    cycles(64);
    wait_idle(ST_TRK_BUSY, 20000, "tracking", 8);
    cycles(300);
  endtask

  // worst distances of the tracked codes of set point s from the model's centres, in codes
  typedef struct {
    int write;
    int write_budget;
    int read;
    int gate;
  } distance_t;

  task automatic measure(int s, output distance_t distance);
    tb_codes_t got;
    distance = '{write: 0, write_budget: 0, read: 0, gate: 0};
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        got = port_codes(c, r);
        for (int l = 0; l < LANES; l++) begin
          int d;
          int count;
          int lag;
          int budget;
          int gate_target;
          d = cfg.byte_mode ? l : 0;
          count = int'(round_count[c][r][d]);
          lag = int'($ceil(abs_real(tb_trn_top.u_phy.dqs2dq_ps(c, r, d)
                                    - real'(delay_of(int'(cfg.sp[s].osc_ps), count)) / 16.0)
                           / tb_trn_top.u_phy.code_delay_ps(s)));
          budget = int'((cfg.osc_threshold == 0) ? 1 : cfg.osc_threshold) + 1 + lag;
          if (budget > distance.write_budget) distance.write_budget = budget;
          for (int b = 0; b < LANE_BITS; b++) begin
            int wd;
            int rd;
            wd = abs_int(int'(got.wr_dq[l][b]) - int'($floor(tb_trn_top.u_phy.wr_centre(s, c, r, l, b))));
            rd = abs_int(int'(got.rd_dqs[l]) + int'(got.rd_dq[l][b])
                         - int'($floor(tb_trn_top.u_phy.rd_centre(s, c, r, l, b))));
            if (wd > distance.write) distance.write = wd;
            if (wd > budget)
              fail($sformatf("sp%0d ch%0d rank %0d lane %0d bit %0d: write code %0d, eye centre %0.1f, budget %0d", s, c,
                             r, l, b, got.wr_dq[l][b], tb_trn_top.u_phy.wr_centre(s, c, r, l, b), budget));
            if (rd > distance.read) distance.read = rd;
          end
          gate_target = sat_code(tb_trn_top.u_phy.gate_edge(s, c, r, l) + int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
          if (abs_int(int'(got.gate[l]) - gate_target) > distance.gate) distance.gate = abs_int(int'(got.gate[l]) - gate_target);
        end
      end
    end
    checks++;
  endtask

  // read codes of set point a after a switch from b: one step of b's loops, in a's codes, on top of the
  // threshold and the rounding of the offset
  function automatic int read_budget(int a, int b);
    return 2 + int'($ceil(tb_trn_top.u_phy.code_delay_ps(b) / tb_trn_top.u_phy.code_delay_ps(a)));
  endfunction

  // idle drift of tDQS2DQ at every pair of set points: the returning set point's offsets come from the load
  task automatic test_idle_dqs2dq();
    distance_t distance;
    cfg.ranks = 2'b01;
    cfg.byte_mode = 1;
    mission_cfg();
    bring_up();
    train_three();
    cfg.osc_en = 1;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 20;
    for (int s = 0; s < NUM_SP; s++) cfg.sp[s].osc_interval = 1;
    program_tracking();
    irq_clear();
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    foreach (set_point_pairs[i]) begin
      int a;
      int b;
      real rate;
      a = set_point_pairs[i][0];
      b = set_point_pairs[i][1];
      if (tb_trn_top.u_mc.sp != a) switch_to(a);
      cycles(2000);
      switch_to(b);

      // 100 ps in 40 us, die 0 up and die 1 down, the other way on odd pairs; a round at set point 2 then sees
      // under 10 ps of change, well inside OSC_LIMIT
      rate = (i % 2 == 0) ? 2.5 : -2.5;
      for (int c = 0; c < NUM_CH; c++) begin
        tb_trn_top.u_phy.set_dqs2dq_drift(c, 0, 0, rate);
        tb_trn_top.u_phy.set_dqs2dq_drift(c, 0, 1, -rate);
      end
      cycles(us_cycles(b, 40.5));
      for (int c = 0; c < NUM_CH; c++) begin
        tb_trn_top.u_phy.set_dqs2dq_drift(c, 0, 0, 0.0);
        tb_trn_top.u_phy.set_dqs2dq_drift(c, 0, 1, 0.0);
      end
      osc_now_and_wait($sformatf("last round at set point %0d", b));
      wait_rounds_idle();
      note($sformatf("tDQS2DQ %0.1f and %0.1f ps, back to set point %0d", tb_trn_top.u_phy.dqs2dq_ps(0, 0, 0),
                     tb_trn_top.u_phy.dqs2dq_ps(0, 0, 1), a));
      switch_to(a);
      measure(a, distance);
      $display("switch %0d to %0d after idle tDQS2DQ drift: write %0d codes (budget %0d), read %0d, gate %0d", b, a,
               distance.write, distance.write_budget, distance.read, distance.gate);
      check_read_held(a, 0, $sformatf("set point %0d after tDQS2DQ drift at %0d", a, b));
      cycles(3000);
    end
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    expect_errors('0, "idle tDQS2DQ drift");
    for (int s = 0; s < NUM_SP; s++) check_kept(s, "after idle drift");
  endtask

  // idle drift of tDQSCK, with the read centres and the gate moving, followed by the read and gate loops
  task automatic test_idle_dqsck();
    distance_t distance;
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_three();
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    cfg.vote_threshold = 4;
    cfg.gate_threshold = 4;
    program_tracking();
    tb_trn_top.u_phy.set_dqsck_moves_rd_eye(1);
    tb_trn_top.u_phy.set_gate_window(128, 16, -int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
    irq_clear();
    tb_trn_top.u_mc.write_percent = 20;
    tb_trn_top.u_mc.traffic_gap = 2;
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    foreach (set_point_pairs[i]) begin
      int a;
      int b;
      a = set_point_pairs[i][0];
      b = set_point_pairs[i][1];
      if (tb_trn_top.u_mc.sp != a) switch_to(a);
      cycles(2000);
      switch_to(b);

      // 60 ps in 20 us, up on even pairs and down on odd ones, then time for the loops to settle
      for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqsck_drift(c, 0, (i % 2 == 0) ? 3.0 : -3.0);
      cycles(us_cycles(b, 20.0));
      for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqsck_drift(c, 0, 0.0);
      cycles(us_cycles(b, 6.0));
      note($sformatf("tDQSCK drift %0.1f ps, back to set point %0d", tb_trn_top.u_phy.dqsck_ps(0, 0), a));
      switch_to(a);
      measure(a, distance);
      $display("switch %0d to %0d after idle tDQSCK drift: read %0d codes, gate %0d (budget %0d)", b, a, distance.read,
               distance.gate, read_budget(a, b));
      checks++;
      if (distance.read > read_budget(a, b) || distance.gate > read_budget(a, b))
        fail($sformatf("set point %0d after tDQSCK drift at %0d: read %0d and gate %0d codes from the centres, budget %0d",
                       a, b, distance.read, distance.gate, read_budget(a, b)));
      cycles(3000);
    end
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    expect_errors('0, "idle tDQSCK drift");
    for (int s = 0; s < NUM_SP; s++) check_kept(s, "after idle drift");
  endtask

  // every die's tDQS2DQ moved by the same step
  task automatic step_delays(real ps);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int d = 0; d < 2; d++) tb_trn_top.u_phy.set_dqs2dq(c, r, d, tb_trn_top.u_phy.dqs2dq_ps(c, r, d) + ps);
      end
    end
  endtask

  // write offsets wait for a gap in back-to-back writes, and a switch drops a pending one
  task automatic test_write_gap();
    bit done;
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    train_and_check(1, S_CBT);
    switch_to(1);
    train_and_check(1, 6'h3e);
    switch_to(0);
    cfg.osc_en = 1;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 20;
    program_tracking();
    irq_clear();

    // writes resume at the release of the round, as the script waits only the gap of an mrr
    tb_trn_top.u_mc.upd_end_wait = '{8, 4, 2};
    tb_trn_top.u_mc.write_burst_len = 8;
    tb_trn_top.u_mc.write_percent = 80;
    tb_trn_top.u_mc.traffic_gap = 0;
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    cycles(2000);
    for (int i = 0; i < 6; i++) begin
      step_delays((i % 2 == 0) ? 9.0 : -7.0);
      osc_now_and_wait($sformatf("round %0d under writes", i));
      cycles(1500);
    end
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    check_osc_tracking(0, 0, "after rounds under back-to-back writes");

    // a switch taken as the round releases the bus, while its offset is still to come or pending
    tb_trn_top.u_mc.traffic_on = 1;
    cycles(1000);
    step_delays(9.0);
    reg_write(R_IRQ_STATUS, 32'(1) << (IRQ_EV0 + EV_ROUND));
    command(CMD_OSC_NOW);
    wait (tb_trn_top.mc_phyupd_ack === 1'b1);
    wait (tb_trn_top.mc_phyupd_req === 1'b0);
    note("round released, switch requested");
    tb_trn_top.u_mc.switch_to(1, done);
    if (!done) fail("switch after the round did not complete");
    wait_idle(ST_FC_BUSY, 2000, "switch", 8);
    wait_round("round cut by the switch");
    cycles(1500);
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    check_osc_tracking(1, 0, "set point 1 after a switch with an offset pending");
    tb_trn_top.u_mc.traffic_on = 1;
    cycles(3000);
    switch_to(0);
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    check_osc_tracking(0, 0, "back at set point 0");
    traffic_for(3000);
    expect_errors('0, "write offsets in write gaps");
  endtask

  // a step of tDQS2DQ beyond OSC_LIMIT in a long self-refresh: the SRX round holds it, the confirming round takes it
  task automatic test_sr_step();
    logic [31:0] st;
    int windows;
    longint exit_at;
    mission_start(2'b11);
    cfg.osc_threshold = 1;
    cfg.osc_limit = 20;
    program_tracking();
    cycles(2000);
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_mc.self_refresh_enter(c, 1);
    cycles(us_cycles(0, 10.0));
    for (int c = 0; c < NUM_CH; c++) begin
      tb_trn_top.u_phy.set_dqs2dq(c, 1, 0, tb_trn_top.u_phy.dqs2dq_ps(c, 1, 0) + 30.0);
      tb_trn_top.u_phy.set_dqs2dq(c, 1, 1, tb_trn_top.u_phy.dqs2dq_ps(c, 1, 1) + 30.0);
    end
    cycles(us_cycles(0, 10.0));
    irq_clear();
    windows = tb_trn_top.u_mc.windows;
    exit_at = tb_trn_top.u_mc.edge_n;
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_mc.self_refresh_exit(c, 1);
    while (tb_trn_top.u_mc.windows - windows < 2 && tb_trn_top.u_mc.edge_n - exit_at < 8000) cycles(16);
    note($sformatf("%0d rounds after the exit", tb_trn_top.u_mc.windows - windows));
    checks++;
    if (tb_trn_top.u_mc.windows - windows < 2)
      fail("no confirming round within 8000 cycles of the exit from self-refresh");
    wait_rounds_idle();
    irq_status(st);
    if (!st[ERR_OSC_LIMIT]) fail($sformatf("a step of 30 ps beyond the limit raised no OSC_LIMIT (IRQ_STATUS %h)", st));
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    check_osc_tracking(0, 0, "after the confirming round");
    traffic_for(3000);
  endtask

  // unit reset with its reads in flight at set point 2, the controller's reads following at once
  task automatic test_reset_reads();
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    train_and_check(2, S_CBT);
    switch_to(2);
    train_and_check(2, 6'h3e);
    cfg.osc_en = 1;
    program_tracking();
    tb_trn_top.u_mc.upd_end_wait = '{8, 4, 2};
    tb_trn_top.u_mc.write_percent = 20;
    tb_trn_top.u_mc.traffic_gap = 0;
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    cycles(3000);
    for (int i = 0; i < 8; i++) begin
      command(CMD_OSC_NOW);
      wait (tb_trn_top.mc_phyupd_ack === 1'b1);
      do @(posedge tb_trn_top.clk);
      while (!(tb_trn_top.phy_cmd_valid[0] === 1'b1 && tb_trn_top.phy_prim[0] == '0 && tb_trn_top.phy_cmd[0] == CMD_MRR));
      cycles(i);
      unit_reset(2, 0, 0, $sformatf("reset %0d cycles after an MRR", i));
      reprogram();
      program_tracking();
      wait_idle(ST_FC_BUSY, 2000, "recovery", 8);
      cycles($urandom_range(500, 1500));
    end
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    checks++;
    if (tb_trn_top.u_mc.reads_checked == 0) fail("no controller read was checked");
    for (int s = 0; s < NUM_SP; s += 2) check_kept(s, "after resets with reads in flight");
  endtask

  // rank power state through resets of the unit, and SRE and SRX while the unit is held in reset
  task automatic test_reset_sr();
    logic [31:0] st;
    logic [31:0] count;
    mission_start(2'b11);
    cycles(2000);
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_mc.self_refresh_enter(c, 1);
    unit_reset(4, 0, 0, "reset with rank 1 in self-refresh");
    reprogram();
    program_tracking();
    wait_idle(ST_FC_BUSY, 2000, "recovery", 8);
    reg_read(R_STATUS, st);
    checks++;
    if (st[23:20] !== 4'b1010) fail($sformatf("STATUS.SR %b after the reset, rank 1 of both channels asleep", st[23:20]));
    osc_now_and_wait("round after the reset");
    wait_rounds_idle();
    reg_read(R_OSC_COUNT + 12'h4, count);
    if (count !== '0) fail($sformatf("the round counted rank 1 in self-refresh (%h)", count));

    // SRX of rank 1 and SRE of rank 0 of channel 1 while the unit is held in reset
    @(posedge tb_trn_top.clk);
    tb_trn_top.trn_rst_n <= 0;
    cycles(4);
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_mc.self_refresh_exit(c, 1);
    tb_trn_top.u_mc.self_refresh_enter(1, 0);
    cycles(20);
    @(posedge tb_trn_top.clk);
    tb_trn_top.trn_rst_n <= 1;
    cycles(4);
    reprogram();
    program_tracking();
    wait_idle(ST_FC_BUSY, 2000, "recovery", 8);
    reg_read(R_STATUS, st);
    checks++;
    if (st[23:20] !== 4'b0100)
      fail($sformatf("STATUS.SR %b after SRE and SRX in reset, only rank 0 of channel 1 asleep", st[23:20]));
    osc_now_and_wait("round after SRE and SRX in reset");
    wait_rounds_idle();
    reg_read(R_OSC_COUNT + 12'h8, count);
    if (count !== '0) fail($sformatf("the round counted channel 1 rank 0 in self-refresh (%h)", count));
    reg_read(R_OSC_COUNT + 12'h4, count);
    if (!count_ok(0, 1, 0, 0, int'(count[15:0])))
      fail($sformatf("rank 1 count %0d after its exit in reset", count[15:0]));
    tb_trn_top.u_mc.self_refresh_exit(1, 0);
    osc_now_and_wait("round with every rank awake");
    wait_rounds_idle();
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    check_osc_tracking(0, 0, "after the resets");
    expect_errors('0, "self-refresh through resets");
  endtask

  // a write code driven past 255 and back, then a read code held at its clamp by one-sided votes
  task automatic test_clamp();
    logic [31:0] st;
    cfg.ranks = 2'b01;
    mission_cfg();
    cfg.sweep[STEP_WREYE].code_end = 255;
    cfg.sweep[STEP_RDEYE].code_end = 255;
    bring_up();
    tb_trn_top.u_phy.set_eye(trn_phy_pkg::PATH_WR, 0, 0, 0, 0, 3, 236.0, 30.0);
    for (int b = 0; b < LANE_BITS; b++)
      tb_trn_top.u_phy.set_eye(trn_phy_pkg::PATH_RD, 0, 0, 0, 0, b, 236.0 + real'(b % 3), 30.0);
    train_and_check(0, 6'h3f);
    train_and_check(1, S_CBT);
    switch_to(1);
    train_and_check(1, 6'h3e);
    switch_to(0);
    cfg.osc_en = 1;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 20;
    program_tracking();

    // up by 6 x 15 ps, which takes the code of bit 3 past 255, then back in the same steps
    for (int i = 0; i < 12; i++) begin
      real step;
      step = (i < 6) ? 15.0 : -15.0;
      tb_trn_top.u_phy.set_dqs2dq(0, 0, 0, tb_trn_top.u_phy.dqs2dq_ps(0, 0, 0) + step);
      osc_round(0, '0, $sformatf("write step %0d", i), 0);
    end
    checks++;
    if (tb_trn_top.phy_wr_dq_code[0][0][0] !== trained[0][0][0].wr_dq[0])
      fail("write codes of ch0 lane 0 did not return exactly to the trained ones");
    irq_status(st);
    traffic_for(2000);

    // read centres 22 codes up at set point 0, so the votes stay late with lane 0 of ch0 held at 255
    irq_clear();
    cfg.osc_en = 0;
    cfg.rd_en = 1;
    cfg.vote_threshold = 4;
    program_tracking();
    tb_trn_top.u_phy.set_dqsck_moves_rd_eye(1);
    tb_trn_top.u_mc.write_percent = 20;
    tb_trn_top.u_mc.traffic_gap = 2;
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqsck_drift(c, 0, 4.0);
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    cycles(us_cycles(0, 20.0));
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqsck_drift(c, 0, 0.0);
    cycles(us_cycles(0, 20.0));
    irq_status(st);
    checks++;
    if (!st[ERR_CLAMP]) fail("read steps at a clamped code raised no CLAMP");
    if (tb_trn_top.phy_rd_dqs_code[0][0][0] !== 8'd255)
      fail($sformatf("ch0 lane 0 read DQS code %0d, expected held at 255", tb_trn_top.phy_rd_dqs_code[0][0][0]));
    switch_to(1);
    tb_trn_top.u_mc.traffic_on = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        int moved;
        int allowed;
        moved = int'(tb_trn_top.phy_rd_dqs_code[c][0][l]) - int'(trained[1][c][0].rd_dqs[l]);
        allowed = int'($ceil(tb_trn_top.u_phy.dqsck_ps(c, 0) / tb_trn_top.u_phy.code_delay_ps(1))) + 2;
        $display("set point 1 ch%0d lane %0d: read DQS code moved %0d codes after the clamp, drift %0.1f ps", c, l,
                 moved, tb_trn_top.u_phy.dqsck_ps(c, 0));
        if (moved < 0 || moved > allowed)
          fail($sformatf("set point 1 ch%0d lane %0d read DQS code moved %0d codes, allowed 0 to %0d", c, l, moved,
                         allowed));
      end
    end
    tb_trn_top.u_mc.traffic_on = 1;
    cycles(4000);
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
  endtask

  // worst distance of the tracked codes from the model's centres, after rounds and after switches
  task automatic test_track_accuracy();
    distance_t distance;
    int worst_round;
    int round_budget;
    int worst_write;
    int worst_read;
    int worst_gate;
    cfg.ranks = 2'b11;
    cfg.byte_mode = 1;
    mission_cfg();
    bring_up();
    train_three();
    cfg.osc_en = 1;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 20;
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    cfg.vote_threshold = 8;
    cfg.gate_threshold = 8;
    program_tracking();
    tb_trn_top.u_phy.set_gate_window(128, 16, -int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
    irq_clear();
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        tb_trn_top.u_phy.set_dqs2dq_drift(c, r, 0, 1.5);
        tb_trn_top.u_phy.set_dqs2dq_drift(c, r, 1, -1.5);
      end
    end

    // write codes once each round's offsets are applied
    worst_round = 0;
    round_budget = 0;
    for (int i = 0; i < 12; i++) begin
      osc_now_and_wait($sformatf("accuracy round %0d", i));
      cycles(300);
      write_gap();
      measure(0, distance);
      if (distance.write > worst_round) worst_round = distance.write;
      if (distance.write_budget > round_budget) round_budget = distance.write_budget;
      cycles(1500);
    end

    // every tracked code after switches, with the delays drifting on and rounds at every set point
    for (int s = 0; s < NUM_SP; s++) cfg.sp[s].osc_interval = 2;
    program_tracking();
    worst_write = 0;
    worst_read = 0;
    worst_gate = 0;
    foreach (set_point_pairs[i]) begin
      int a;
      a = set_point_pairs[i][1];
      switch_to(set_point_pairs[i][0]);
      cycles(us_cycles(set_point_pairs[i][0], 4.0));

      // the load takes the drift state of the last round, so the switch follows a round seen to end
      settle_round($sformatf("last round at set point %0d", set_point_pairs[i][0]));
      switch_to(a);
      measure(a, distance);
      if (distance.write > worst_write) worst_write = distance.write;
      if (distance.read > worst_read) worst_read = distance.read;
      if (distance.gate > worst_gate) worst_gate = distance.gate;
      cycles(us_cycles(a, 4.0));
    end
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(300);
    $display("accuracy: write codes after a round within %0d codes (budget %0d), after a switch write %0d, read %0d, gate %0d codes",
             worst_round, round_budget, worst_write, worst_read, worst_gate);
    expect_errors('0, "tracking accuracy");
  endtask
