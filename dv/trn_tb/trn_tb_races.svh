  // unit activity at the phy ports once the acknowledge has been withdrawn
  bit     withdraw_watch = 0;
  int     withdraw_faults = 0;
  int     withdraw_seen = 0;
  int     late_enables = 0;
  longint watch_n = 0;
  longint ack_low_at = -1;
  logic   watch_ack_q = 0;
  longint unit_rd_due[NUM_CH][$];
  longint unit_wr_due[NUM_CH][$];

  function automatic bit same_group(int c);
    return tb_trn_top.phy_cmd_valid[c] === tb_trn_top.mc_cmd_valid[c]
           && (!tb_trn_top.mc_cmd_valid[c]
               || (tb_trn_top.phy_prim[c] == '0 && tb_trn_top.phy_cmd[c] == tb_trn_top.mc_cmd[c]
                   && tb_trn_top.phy_cs[c] == tb_trn_top.mc_cs[c] && tb_trn_top.phy_bank[c] == tb_trn_top.mc_bank[c]
                   && tb_trn_top.phy_row[c] == tb_trn_top.mc_row[c] && tb_trn_top.phy_col[c] == tb_trn_top.mc_col[c]
                   && tb_trn_top.phy_ma[c] == tb_trn_top.mc_ma[c] && tb_trn_top.phy_op[c] == tb_trn_top.mc_op[c]));
  endfunction

  function automatic void withdraw_fault(string msg);
    withdraw_faults++;
    if (withdraw_faults <= 10) fail(msg);
    else errors++;
  endfunction

  function automatic bit take_due(ref longint due[$], input longint n);
    while (due.size() > 0 && due[0] < n) void'(due.pop_front());
    if (due.size() > 0 && due[0] == n) begin
      void'(due.pop_front());
      return 1;
    end
    return 0;
  endfunction

  // Enables of the unit's commands up to the first cycle with the acknowledge low are still due, as the
  // specification lets that data drain. Anything else of the unit after that cycle is a fault.
  always @(posedge tb_trn_top.clk) begin
    if (withdraw_watch) begin
      logic ack;
      logic req;
      ack = tb_trn_top.mc_phyupd_ack;
      req = tb_trn_top.mc_phyupd_req;
      watch_n++;
      if (ack && !watch_ack_q) begin
        ack_low_at = -1;
        for (int c = 0; c < NUM_CH; c++) begin
          unit_rd_due[c].delete();
          unit_wr_due[c].delete();
        end
      end
      if (!ack && watch_ack_q && req) begin
        ack_low_at = watch_n;
        withdraw_seen++;
      end

      for (int c = 0; c < NUM_CH; c++) begin
        bit unit_cmd;
        bit rd_due;
        bit wr_due;
        unit_cmd = tb_trn_top.phy_cmd_valid[c] && !same_group(c);

        // commands of the unit's window
        if (((ack && ack_low_at < 0) || watch_n == ack_low_at) && unit_cmd && tb_trn_top.phy_prim[c] == '0) begin
          if (tb_trn_top.phy_cmd[c] == CMD_MRR
              || (tb_trn_top.phy_cmd[c] == CMD_MPC && tb_trn_top.phy_op[c] inside {MPC_RD_FIFO, MPC_RD_DQCAL})) begin
            unit_rd_due[c].push_back(watch_n + longint'(cfg.sp[tb_trn_top.u_mc.sp].rddata_en));
            unit_rd_due[c].push_back(watch_n + longint'(cfg.sp[tb_trn_top.u_mc.sp].rddata_en) + 1);
          end
          if (tb_trn_top.phy_cmd[c] == CMD_MPC && tb_trn_top.phy_op[c] == MPC_WR_FIFO) begin
            unit_wr_due[c].push_back(watch_n + longint'(cfg.sp[tb_trn_top.u_mc.sp].wrlat));
            unit_wr_due[c].push_back(watch_n + longint'(cfg.sp[tb_trn_top.u_mc.sp].wrlat) + 1);
          end
        end

        if (ack_low_at >= 0 && watch_n > ack_low_at) begin
          rd_due = take_due(unit_rd_due[c], watch_n);
          wr_due = take_due(unit_wr_due[c], watch_n);
          if (rd_due || wr_due) late_enables++;
          if (unit_cmd)
            withdraw_fault($sformatf("ch%0d: command %0d prim %0d op %h from the unit %0d cycles after the first cycle with the acknowledge low",
                                     c, tb_trn_top.phy_cmd[c], tb_trn_top.phy_prim[c], tb_trn_top.phy_op[c],
                                     watch_n - ack_low_at));
          if (watch_n >= ack_low_at + 2 && tb_trn_top.mc_cmd_valid[c] && !same_group(c))
            withdraw_fault($sformatf("ch%0d: controller command %0d not passed %0d cycles after the acknowledge fell", c,
                                     tb_trn_top.mc_cmd[c], watch_n - ack_low_at));
          if (tb_trn_top.phy_rddata_en[c] && !tb_trn_top.mc_rddata_en[c] && !rd_due)
            withdraw_fault($sformatf("ch%0d: phy_rddata_en with no read command and no controller enable, %0d cycles after the acknowledge fell",
                                     c, watch_n - ack_low_at));
          if (rd_due && tb_trn_top.mc_rddata_en[c])
            withdraw_fault($sformatf("ch%0d: read enables of the unit and of the controller in one cycle, %0d cycles after the acknowledge fell",
                                     c, watch_n - ack_low_at));
          if (tb_trn_top.phy_wrdata_en[c] && !tb_trn_top.mc_wrdata_en[c] && !wr_due)
            withdraw_fault($sformatf("ch%0d: phy_wrdata_en of the unit %0d cycles after the acknowledge fell", c,
                                     watch_n - ack_low_at));
          if (wr_due && tb_trn_top.mc_wrdata_en[c])
            withdraw_fault($sformatf("ch%0d: write enables of the unit and of the controller in one cycle, %0d cycles after the acknowledge fell",
                                     c, watch_n - ack_low_at));
        end
      end
      watch_ack_q = ack;
    end
  end

  // A read-eye start whose acknowledge is withdrawn some cycles after the unit's first command, with reads and
  // writes of the controller on both channels as soon as the request falls.
  task automatic test_withdraw_traffic(int first, int last);
    logic [31:0] st;
    mission_cfg();
    cfg.ranks = 2'b01;
    bring_up();
    train_and_check(0, 6'h3f);
    cfg.sweep[STEP_RDEYE] = '{code_start: 40, code_end: 160, code_step: 1, vref_en: 0, vref_start: 0, vref_end: 0,
                              vref_step: 1, repeats: 2, min_width: 4, edge_zeros: 4, edge_offset: 0};
    for (int w = 0; w < 3; w++)
      reg_write(R_SWEEP + 12'(16 * STEP_RDEYE + 4 * w), sweep_words(cfg.sweep[STEP_RDEYE])[w]);
    cfg.steps = S_RDEYE;
    cfg.target_sp = 0;
    cfg.start_ranks = 2'b01;
    cfg.start_chs = 2'b11;
    cfg.win_per_step = 1;
    reg_write(R_TRAIN, train_word(cfg));

    // The script ends with the largest gap of the set point. Without CBT and Vref waits that is T_WR_RD, so the
    // controller's reads and writes follow the window within 16 cycles.
    cfg.sp[0].t_vref = 16;
    cfg.sp[0].t_cbt = 16;
    reg_write(R_SP + 12'(8), sp_words(cfg.sp[0])[2]);
    tb_trn_top.u_mc.upd_end_wait = '{16, 8, 4};
    tb_trn_top.u_mc.burst_len = 6;
    tb_trn_top.u_mc.traffic_gap = 0;
    tb_trn_top.u_mc.refresh_on = 1;
    withdraw_watch = 1;

    for (int w = first; w <= last; w++) begin
      int seen;
      snapshot(0);
      irq_clear();
      seen = withdraw_seen;
      tb_trn_top.u_mc.traffic_on = 1;
      command(CMD_START);

      // count from the unit's first command in the window
      do @(posedge tb_trn_top.clk);
      while (!(tb_trn_top.mc_phyupd_ack === 1'b1 && tb_trn_top.phy_cmd_valid != '0));
      repeat (w) @(posedge tb_trn_top.clk);
      tb_trn_top.u_mc.upd_withdraw_now = 1;
      wait (tb_trn_top.mc_phyupd_ack === 1'b0);
      wait (tb_trn_top.mc_phyupd_req === 1'b0);
      tb_trn_top.u_mc.upd_withdraw_now = 0;
      note($sformatf("acknowledge withdrawn %0d cycles after the first command", w));
      cycles(400);
      tb_trn_top.u_mc.traffic_on = 0;
      wait_idle(ST_BUSY, 20000, "withdrawn start", 16);
      cycles(200);

      irq_status(st);
      checks++;
      if (withdraw_seen == seen) fail($sformatf("withdrawal %0d: the acknowledge fell with the request low", w));
      if (st[NUM_ERR-1:0] !== err_bit(ERR_WITHDRAW) || !st[IRQ_EV0+EV_DONE])
        fail($sformatf("withdrawal %0d: IRQ_STATUS %h, expected WITHDRAW and DONE", w, st));
      for (int c = 0; c < NUM_CH; c++) begin
        tb_codes_t got;
        read_rank(0, c, 0, got);
        checks++;
        if (got !== prior[c][0]) begin
          fail($sformatf("withdrawal %0d: ch%0d codes changed by the cut read eye", w, c));
          show_codes("seen", got);
          show_codes("before", prior[c][0]);
        end
      end
    end
    withdraw_watch = 0;
    $display("withdrawals %0d, unit enables drained after the fall %0d, faults %0d, controller reads checked %0d",
             withdraw_seen, late_enables, withdraw_faults, tb_trn_top.u_mc.reads_checked);
    checks++;
    if (tb_trn_top.u_mc.reads_checked == 0) fail("no controller read was checked");
  endtask

  // gaps as short as the script rule allows, so the stream resumes soon after each window
  task automatic short_gaps();
    cfg.sp[0].t_vref = 16;
    cfg.sp[0].t_cbt = 16;
    reg_write(R_SP + 12'(8), sp_words(cfg.sp[0])[2]);
    tb_trn_top.u_mc.upd_end_wait = '{16, 8, 4};
  endtask

  // write codes at the ports, read while the stream runs, against the offsets of the last round's counts
  task automatic check_offsets_out(tb_codes_t stored[NUM_CH], string what);
    for (int c = 0; c < NUM_CH; c++) begin
      tb_codes_t got;
      got = port_codes(c, 0);
      checks++;
      for (int l = 0; l < LANES; l++) begin
        int count;
        int m;
        int off;
        count = int'(round_count[c][0][cfg.byte_mode ? l : 0]);
        m = delay_of(int'(cfg.sp[0].osc_ps), count);
        off = (stored[c].d0[l] == 0) ? 0 : offset_of(code_scale(0), m, int'(stored[c].d0[l]));
        for (int b = 0; b < LANE_BITS; b++) begin
          int want;
          want = sat_code(int'(stored[c].wr_dq[l][b]) + off);
          if (int'(got.wr_dq[l][b]) != want) begin
            fail($sformatf("%s: ch%0d lane %0d bit %0d write code %0d, trained %0d plus offset %0d (count %0d, M %0d, d0 %0d)",
                           what, c, l, b, got.wr_dq[l][b], stored[c].wr_dq[l][b], off, count, m, stored[c].d0[l]));
            break;
          end
        end
      end
    end
  endtask

  // Rounds under a write every third cycle on both channels, so that no write gap opens outside the windows.
  // Every offset must reach the ports through a step window within GAP_TIMEOUT of becoming pending, and every
  // die's offset is pending by the ROUND event at the latest.
  task automatic test_gap_writes(int first, int last);
    tb_codes_t stored[NUM_CH];
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    short_gaps();
    cfg.osc_en = 1;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 400;
    program_tracking();
    irq_clear();
    for (int c = 0; c < NUM_CH; c++) read_rank(0, c, 0, stored[c]);
    tb_trn_top.u_mc.stream_every = 3;
    tb_trn_top.u_mc.stream_reads = 0;
    tb_trn_top.u_mc.upd_ack_after = 4;

    for (int g = first; g <= last; g++) begin
      int windows;
      int writes;
      cfg.gap_timeout = 16'(g);
      reg_write(R_VOTE, {cfg.gap_timeout, cfg.gate_threshold, cfg.vote_threshold});
      tb_trn_top.u_mc.stream_on = 1;
      cycles(100);
      step_delays((g % 2 == 0) ? 40.0 : -40.0);
      reg_write(R_IRQ_STATUS, 32'(1) << (IRQ_EV0 + EV_ROUND));
      windows = tb_trn_top.u_mc.windows;
      command(CMD_OSC_NOW);
      wait_round($sformatf("GAP_TIMEOUT %0d", g));
      writes = tb_trn_top.u_mc.writes_done;
      cycles(g + 600);
      checks++;
      if (tb_trn_top.u_mc.writes_done - writes < 100) fail($sformatf("GAP_TIMEOUT %0d: the write stream stalled", g));
      check_offsets_out(stored, $sformatf("GAP_TIMEOUT %0d, under writes, %0d windows since the request", g,
                                          tb_trn_top.u_mc.windows - windows));
      tb_trn_top.u_mc.stream_on = 0;
      cycles(100);
      check_offsets_out(stored, $sformatf("GAP_TIMEOUT %0d, writes stopped", g));
    end
    expect_errors('0, "rounds under unbroken writes");
  endtask

  // Votes in one direction under a read every third cycle: every read step reaches the ports through step
  // windows, so the read codes follow the moving centre.
  task automatic test_gap_reads(int gaps[$]);
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    short_gaps();
    cfg.rd_en = 1;
    cfg.gate_en = 1;
    cfg.vote_threshold = 8;
    cfg.gate_threshold = 8;
    program_tracking();
    tb_trn_top.u_phy.set_gate_window(128, 16, -int'($signed(cfg.sweep[STEP_GATE].edge_offset)));
    irq_clear();
    tb_trn_top.u_mc.stream_every = 3;
    tb_trn_top.u_mc.stream_reads = 1;
    tb_trn_top.u_mc.upd_ack_after = 4;
    foreach (gaps[i]) begin
      int windows;
      cfg.gap_timeout = 16'(gaps[i]);
      reg_write(R_VOTE, {cfg.gap_timeout, cfg.gate_threshold, cfg.vote_threshold});
      for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqsck_drift(c, 0, (i % 2 == 0) ? 1.0 : -1.0);
      windows = tb_trn_top.u_mc.windows;
      tb_trn_top.u_mc.stream_on = 1;
      for (int k = 0; k < 4; k++) begin
        cycles(int'(5000.0 / 1.875));
        check_read_tracking(0, 3, $sformatf("GAP_TIMEOUT %0d, under reads, after %0d us", gaps[i], 5 * (k + 1)));
      end
      $display("GAP_TIMEOUT %0d: %0d step windows", gaps[i], tb_trn_top.u_mc.windows - windows);
      checks++;
      if (tb_trn_top.u_mc.windows == windows) fail($sformatf("GAP_TIMEOUT %0d: no step window under unbroken reads", gaps[i]));
      tb_trn_top.u_mc.stream_on = 0;
      cycles(1500);
    end
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.set_dqsck_drift(c, 0, 0.0);
    expect_errors('0, "read steps under unbroken reads");
  endtask

  // write codes at the ports against the trained codes with no offset, and d0 against each lane's count
  task automatic check_base_out(tb_codes_t stored[NUM_CH], string what);
    for (int c = 0; c < NUM_CH; c++) begin
      logic [31:0] counts;
      logic [63:0] w;
      tb_codes_t got;
      got = port_codes(c, 0);
      reg_read(R_OSC_COUNT + 12'(8 * c), counts);
      win_read(0, c, 0, CW_REF, w);
      checks++;
      for (int l = 0; l < LANES; l++) begin
        int m;
        m = delay_of(int'(cfg.sp[0].osc_ps), int'(counts[16*(cfg.byte_mode ? l : 0)+:16]));
        if (int'(w[16*l+:16]) != m)
          fail($sformatf("%s: ch%0d lane %0d d0 %0d, the BASE count gives %0d", what, c, l, w[16*l+:16], m));
        for (int b = 0; b < LANE_BITS; b++) begin
          if (got.wr_dq[l][b] !== stored[c].wr_dq[l][b]) begin
            fail($sformatf("%s: ch%0d lane %0d bit %0d write code %0d, trained %0d with the offset cleared", what, c,
                           l, b, got.wr_dq[l][b], stored[c].wr_dq[l][b]));
            break;
          end
        end
      end
    end
  endtask

  // BASE in a window of its own under a write every third cycle, after a round has moved the write offsets. The
  // reference writes land after the window, so each clears its lane's offset through a step window.
  task automatic test_gap_base(int gaps[$]);
    tb_codes_t stored[NUM_CH];
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    short_gaps();
    cfg.osc_en = 1;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 400;
    program_tracking();
    irq_clear();
    for (int c = 0; c < NUM_CH; c++) read_rank(0, c, 0, stored[c]);
    tb_trn_top.u_mc.stream_every = 3;
    tb_trn_top.u_mc.stream_reads = 0;
    tb_trn_top.u_mc.upd_ack_after = 4;
    cfg.win_per_step = 1;
    cfg.target_sp = 0;
    cfg.steps = S_BASE;
    cfg.start_ranks = 2'b01;
    cfg.start_chs = 2'b11;

    foreach (gaps[i]) begin
      int writes;
      cfg.gap_timeout = 16'(gaps[i]);
      reg_write(R_VOTE, {cfg.gap_timeout, cfg.gate_threshold, cfg.vote_threshold});
      tb_trn_top.u_mc.stream_on = 1;
      cycles(100);
      step_delays((i % 2 == 0) ? 40.0 : -40.0);
      reg_write(R_IRQ_STATUS, 32'(1) << (IRQ_EV0 + EV_ROUND));
      command(CMD_OSC_NOW);
      wait_round($sformatf("GAP_TIMEOUT %0d", gaps[i]));
      cycles(gaps[i] + 600);
      check_offsets_out(stored, $sformatf("GAP_TIMEOUT %0d, offsets before BASE", gaps[i]));

      reg_write(R_TRAIN, train_word(cfg));
      reg_write(R_IRQ_STATUS, 32'(1) << (IRQ_EV0 + EV_DONE));
      command(CMD_START);
      wait_idle(ST_BUSY, 20000, $sformatf("GAP_TIMEOUT %0d, BASE under writes", gaps[i]), 16);
      writes = tb_trn_top.u_mc.writes_done;
      cycles(gaps[i] + 600);
      checks++;
      if (tb_trn_top.u_mc.writes_done - writes < 100) fail($sformatf("GAP_TIMEOUT %0d: the write stream stalled", gaps[i]));
      check_base_out(stored, $sformatf("GAP_TIMEOUT %0d, BASE under writes", gaps[i]));
      tb_trn_top.u_mc.stream_on = 0;
      cycles(100);
      check_base_out(stored, $sformatf("GAP_TIMEOUT %0d, BASE, writes stopped", gaps[i]));
      for (int c = 0; c < NUM_CH; c++) read_rank(0, c, 0, stored[c]);
    end
    expect_errors('0, "BASE under unbroken writes");
  endtask

  // every wr_dq code of a set point, DMI included, through the code window
  task automatic set_wr_dq(int s, logic [7:0] code);
    for (int c = 0; c < NUM_CH; c++) begin
      logic [63:0] w;
      win_write(s, c, 0, CW_WR_DQ0, {8{code}});
      win_write(s, c, 0, CW_WR_DQ1, {8{code}});
      win_read(s, c, 0, CW_DMI_DQS, w);
      w[31:16] = {2{code}};
      win_write(s, c, 0, CW_DMI_DQS, w);
    end
  endtask

  // Write codes of set point s at the ports after a round whose result may have been dropped: each lane's offset
  // comes from D before the round or from the round's own measurement at set point 1, and no code may move
  // further than OSC_THRESHOLD + 1 from its stored value, as nothing drifted.
  task automatic check_no_move(int s, int d_before[NUM_CH][LANES], int m_round[NUM_CH][LANES], string what);
    for (int c = 0; c < NUM_CH; c++) begin
      logic [63:0] w;
      tb_codes_t got;
      got = port_codes(c, 0);
      win_read(s, c, 0, CW_REF, w);
      checks++;
      for (int l = 0; l < LANES; l++) begin
        int d0;
        int off_before;
        int off_round;
        int code;
        d0 = int'(w[16*l+:16]);
        off_before = offset_of(code_scale(s), d_before[c][l], d0);
        off_round = offset_of(code_scale(s), m_round[c][l], d0);
        code = int'(got.wr_dq[l][0]);
        if (code != 8'h80 + off_before && code != 8'h80 + off_round)
          fail($sformatf("%s: sp%0d ch%0d lane %0d write code %0d, expected %0d (D %0d before the round) or %0d (M %0d of the round), d0 %0d",
                         what, s, c, l, code, 8'h80 + off_before, d_before[c][l], 8'h80 + off_round, m_round[c][l], d0));
        if (abs_int(code - 8'h80) > int'(cfg.osc_threshold) + 1)
          fail($sformatf("%s: sp%0d ch%0d lane %0d write code %0d moved from %0d with no drift", what, s, c, l, code,
                         8'h80));
        for (int b = 1; b < LANE_BITS; b++)
          if (got.wr_dq[l][b] !== got.wr_dq[l][0])
            fail($sformatf("%s: sp%0d ch%0d lane %0d bit %0d write code %0d, bit 0 has %0d", what, s, c, l, b,
                           got.wr_dq[l][b], got.wr_dq[l][0]));
      end
    end
  endtask

  // A round at set point 1 whose window ends a few cycles before the controller starts a change to set point
  // 0, where OSC_RUN is run0. Set point 1 keeps its reset OSC_RUN, so the two OSC_PS differ.
  task automatic test_osc_switch(int run0, int first, int last);
    logic [31:0] st;
    cfg.ranks = 2'b01;
    mission_cfg();
    cfg.sp[0].osc_run = 16'(run0);
    bring_up();
    $display("OSC_RUN %0d and OSC_PS %0d at set point 0, %0d and %0d at set point 1", cfg.sp[0].osc_run,
             cfg.sp[0].osc_ps, cfg.sp[1].osc_run, cfg.sp[1].osc_ps);
    train_and_check(0, 6'h3f);
    train_and_check(1, S_CBT);
    switch_to(1);
    train_and_check(1, 6'h3e);
    switch_to(0);
    cfg.osc_en = 1;
    cfg.osc_threshold = 1;
    cfg.osc_limit = 40;
    program_tracking();
    set_wr_dq(0, 8'h80);
    set_wr_dq(1, 8'h80);
    train_and_check(0, S_BASE);
    switch_to(1);

    // the round's last command is an MRR whose data has returned, so the switch need not wait for its gap
    tb_trn_top.u_mc.upd_end_wait = '{0, 0, 0};
    for (int d = first; d <= last; d++) begin
      int d_before[NUM_CH][LANES];
      int m_round[NUM_CH][LANES];
      bit done;
      train_and_check(1, S_BASE);
      for (int c = 0; c < NUM_CH; c++)
        for (int l = 0; l < LANES; l++) d_before[c][l] = ref_d[c][0][l];
      irq_clear();
      command(CMD_OSC_NOW);
      wait (tb_trn_top.mc_phyupd_ack === 1'b1);
      wait (tb_trn_top.mc_phyupd_req === 1'b0);
      repeat (d) @(posedge tb_trn_top.clk);
      tb_trn_top.u_mc.switch_to(0, done);
      if (!done) fail($sformatf("switch %0d cycles after the round did not complete", d));
      wait_idle(ST_FC_BUSY, 2000, "switch", 8);
      note($sformatf("switch to set point 0 started %0d cycles after the round's window", d));
      for (int c = 0; c < NUM_CH; c++)
        for (int l = 0; l < LANES; l++)
          m_round[c][l] = delay_of(int'(cfg.sp[1].osc_ps), int'(window_count[c][0][cfg.byte_mode ? l : 0]));
      cycles(600);
      check_no_move(0, d_before, m_round, $sformatf("switch %0d cycles after the round", d));
      irq_status(st);
      checks++;
      if (st[NUM_ERR-1:0] !== '0) fail($sformatf("switch %0d cycles after the round: error bits %b", d, st[NUM_ERR-1:0]));
      switch_to(1);
      cycles(600);
      check_no_move(1, d_before, m_round, $sformatf("back at set point 1 after switch %0d", d));
    end
    expect_errors('0, "rounds met by a switch");
  endtask

  // CBT patterns at the ports of channel 0, with the cycle of the first one past the CA sweep
  bit     cbt_watch = 0;
  int     cbt_patterns = 0;
  int     cbt_ca_patterns = 0;
  longint cbt_cs_first_at = -1;

  always @(posedge tb_trn_top.clk) begin
    if (cbt_watch && tb_trn_top.phy_cmd_valid[0] && tb_trn_top.phy_prim[0] == PRIM_CBT_PAT) begin
      cbt_patterns++;
      if (cbt_patterns == cbt_ca_patterns + 1) cbt_cs_first_at = tb_trn_top.u_mc.edge_n;
    end
  end

  function automatic int sweep_points(tb_sweep_t s, bit with_vref);
    int codes[$];
    int vrefs[$];
    sweep_codes(s, codes);
    sweep_vrefs(s, vrefs);
    return codes.size() * ((with_vref && s.vref_en) ? vrefs.size() : 1) * ((s.repeats == 0) ? 1 : int'(s.repeats));
  endfunction

  task automatic dram_again();
    tb_trn_top.dram_reset_n = 0;
    cycles(20);
    tb_trn_top.dram_reset_n = 1;
    cycles(20);
    tb_trn_top.u_mc.zq_init();
  endtask

  // one CBT start of set point s cut in its CS sweep, by ABORT after `after` CS patterns or by the deadline
  task automatic cbt_cut(int s, bit by_abort, int after, longint deadline, logic [NUM_ERR-1:0] eye, string what);
    logic [31:0] st;
    logic [NUM_ERR-1:0] want;
    int cs_total;
    cs_total = sweep_points(cfg.sweep[STEP_CBT], 0);

    // move the stored CA, CS and VrefCA off the values the sweeps find, still inside the eyes
    for (int c = 0; c < NUM_CH; c++) begin
      logic [63:0] w;
      win_read(s, c, 0, CW_CA, w);
      w[7:0] = 8'(sat_code(int'(trained[s][c][0].ca) + 6));
      w[15:8] = 8'(sat_code(int'(trained[s][c][0].cs) - 6));
      w[23:16] = 8'h4d;
      win_write(s, c, 0, CW_CA, w);
    end
    snapshot(s);
    irq_clear();
    cfg.steps = S_CBT;
    cfg.target_sp = SP_W'(s);
    cfg.start_ranks = 2'b01;
    cfg.start_chs = 2'b11;
    reg_write(R_TRAIN, train_word(cfg));
    if (!by_abort) reg_write(R_TRN_DEADLINE, 32'(deadline));
    cbt_patterns = 0;
    cbt_cs_first_at = -1;
    pll_moves_expected = 1;
    command(CMD_START);
    if (by_abort) begin
      while (cbt_patterns < cbt_ca_patterns + after) @(posedge tb_trn_top.clk);
      command(CMD_ABORT);
    end
    wait_idle(ST_BUSY, 400000, what, 64);
    pll_moves_expected = 0;
    if (!by_abort) reg_write(R_TRN_DEADLINE, cfg.trn_deadline);
    note($sformatf("%s: %0d CA and %0d CS patterns of %0d", what, cbt_ca_patterns,
                   cbt_patterns - cbt_ca_patterns, cs_total));
    checks++;
    if (cbt_patterns <= cbt_ca_patterns || cbt_patterns >= cbt_ca_patterns + cs_total)
      fail($sformatf("%s: the start was not cut in its CS sweep (%0d patterns)", what, cbt_patterns));
    if (tb_trn_top.model_sp !== 2'(tb_trn_top.u_mc.sp))
      fail($sformatf("%s: the pll runs at set point %0d", what, tb_trn_top.model_sp));

    // a CA eye that the whole start found too narrow may or may not be reported by the cut one
    irq_status(st);
    want = by_abort ? '0 : err_bit(ERR_DEADLINE);
    if ((st[NUM_ERR-1:0] & ~eye) !== want || !st[IRQ_EV0+EV_DONE])
      fail($sformatf("%s: IRQ_STATUS %h, expected DONE%s", what, st, by_abort ? " alone" : " and DEADLINE"));
    for (int c = 0; c < NUM_CH; c++) begin
      tb_codes_t got;
      read_rank(s, c, 0, got);
      checks++;
      if (got !== prior[c][0]) begin
        fail($sformatf("%s: sp%0d ch%0d stored codes changed by the cut step (word 7 %h, was %h)", what, s, c,
                       pack_words(got)[CW_CA], pack_words(prior[c][0])[CW_CA]));
        show_codes("seen", got);
        show_codes("before", prior[c][0]);
      end
      if (s == tb_trn_top.u_mc.sp) check_tracked(s, c, 0, prior[c][0], what);
    end

    // the cut may leave the dram in command-bus training
    dram_again();
  endtask

  // CBT of the active and of another set point, with and without a Vref sweep, cut in the CS sweep by ABORT and
  // by a deadline programmed before the start
  task automatic test_cbt_cut();
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    cbt_watch = 1;
    for (int s = 0; s < 2; s++) begin
      for (int v = 1; v >= 0; v--) begin
        longint window_to_cs;
        int point;
        string what;
        logic [31:0] st;
        logic [NUM_ERR-1:0] eye;
        cfg.sweep[STEP_CBT] = '{code_start: 60, code_end: 200, code_step: 1,
                                vref_en: 1'(v), vref_start: 30, vref_end: 90, vref_step: 30, repeats: 1, min_width: 8,
                                edge_zeros: 4, edge_offset: 0};
        for (int w = 0; w < 3; w++)
          reg_write(R_SWEEP + 12'(16 * STEP_CBT + 4 * w), sweep_words(cfg.sweep[STEP_CBT])[w]);
        cbt_ca_patterns = sweep_points(cfg.sweep[STEP_CBT], 1);

        // A whole start gives the time from the acknowledge to the CS sweep. Its codes are not checked, because
        // the dram resets between the cuts leave VrefCA where the reference does not follow it.
        cbt_patterns = 0;
        irq_clear();
        train(s, S_CBT, 2'b01);
        for (int c = 0; c < NUM_CH; c++) read_rank(s, c, 0, trained[s][c][0]);
        irq_status(st);
        eye = st[NUM_ERR-1:0] & err_bit(ERR_EYE);
        window_to_cs = cbt_cs_first_at - tb_trn_top.u_mc.last_ack_rise;
        point = int'(cfg.sp[s].t_cbt);
        $display("CBT of set point %0d, vref sweep %0d: CS sweep from %0d cycles after the acknowledge", s, v,
                 window_to_cs);

        what = $sformatf("CBT of sp%0d, vref sweep %0d", s, v);
        cbt_cut(s, 1, 1, 0, eye, {what, ", ABORT at the first CS point"});
        cbt_cut(s, 1, 12, 0, eye, {what, ", ABORT at the 12th CS point"});
        cbt_cut(s, 0, 0, window_to_cs + 10 * point, eye, {what, ", deadline in the CS sweep"});
      end
    end
    cbt_watch = 0;
    train_and_check(0, 6'h3f);
  endtask

  // eye-finder writes into the store, counted, and timed from the rise of the acknowledge
  int     eye_writes;
  longint eye_write_first;
  longint eye_write_last;

  // the routed netlist keeps no interface to watch, and its bench runs no test of these writes
  task automatic watch_eye_writes();
    forever begin
      @(posedge tb_trn_top.clk);
`ifndef FLY_GLS
      if (tb_trn_top.u_dut.u_eye_code_if.valid === 1'b1 && tb_trn_top.u_dut.u_eye_code_if.ready === 1'b1) begin
        if (eye_writes == 0) eye_write_first = tb_trn_top.u_mc.edge_n - tb_trn_top.u_mc.last_ack_rise;
        eye_write_last = tb_trn_top.u_mc.edge_n - tb_trn_top.u_mc.last_ack_rise;
        eye_writes++;
      end
`endif
    end
  endtask

  // stored codes off every value the step can write, its references included
  function automatic tb_codes_t moved_codes(logic [NUM_STEPS-1:0] steps, tb_codes_t r);
    if (steps[STEP_RDEYE]) begin
      for (int l = 0; l < LANES; l++) begin
        r.rd_dqs[l] = r.rd_dqs[l] + 8'd3;
        r.rd_vref[l] = r.rd_vref[l] + 8'd7;
        r.e0_rd[l] = r.e0_rd[l] + 16'h0123 + 16'(l);
        for (int b = 0; b < LANE_BITS; b++) r.rd_dq[l][b] = r.rd_dq[l][b] + 8'd2;
      end
    end
    if (steps[STEP_CBT]) begin
      r.ca = 8'(sat_code(int'(r.ca) + 6));
      r.cs = 8'(sat_code(int'(r.cs) - 6));
      r.vref_ca = 8'h4d;
    end
    return r;
  endfunction

  function automatic bit step_results(tb_codes_t got, expect_t e);
    tb_codes_t want;
    want = e.codes;
    for (int l = 0; l < LANES; l++) begin
      if (e.d0_free[l]) want.d0[l] = got.d0[l];
      if (e.e0_rd_free[l]) want.e0_rd[l] = got.e0_rd[l];
      if (e.e0_gate_free[l]) want.e0_gate[l] = got.e0_gate[l];
    end
    return got === want;
  endfunction

  // One start of one step on rank 0 of both channels, cut by a deadline (how 0), a withdrawn acknowledge
  // (how 1) or ABORT (how 2) `at` cycles after the acknowledge rose. Every channel's codes must be all as
  // before or all the step's results.
  task automatic result_cut(int s, logic [NUM_STEPS-1:0] steps, int how, longint at, ref int kept_old,
                            ref int took_new, input string what);
    expect_t e[NUM_CH];
    tb_codes_t got[NUM_CH];
    logic [31:0] st;
    bit all_old;
    bit all_new;
    for (int c = 0; c < NUM_CH; c++) begin
      logic [7:0][63:0] w;
      w = pack_words(moved_codes(steps, trained[s][c][0]));
      for (int i = 0; i < CODE_WORDS; i++) win_write(s, c, 0, i, w[i]);
    end
    snapshot(s);
    for (int c = 0; c < NUM_CH; c++) e[c] = ref_start(s, c, 0, steps, prior[c][0]);
    irq_clear();
    cfg.steps = steps;
    cfg.target_sp = SP_W'(s);
    cfg.start_ranks = 2'b01;
    cfg.start_chs = 2'b11;
    reg_write(R_TRAIN, train_word(cfg));
    if (how == 0) reg_write(R_TRN_DEADLINE, 32'(at));
    if (how == 1) tb_trn_top.u_mc.upd_withdraw_after = int'(at);
    eye_writes = 0;
    pll_moves_expected = 1;
    command(CMD_START);
    if (how == 2) begin
      wait (tb_trn_top.mc_phyupd_ack === 1'b1);
      while (tb_trn_top.u_mc.edge_n - tb_trn_top.u_mc.last_ack_rise < at) @(posedge tb_trn_top.clk);
      command(CMD_ABORT);
    end
    wait_idle(ST_BUSY, 400000, what, 1);
    pll_moves_expected = 0;
    if (how == 0) reg_write(R_TRN_DEADLINE, cfg.trn_deadline);
    tb_trn_top.u_mc.upd_withdraw_after = -1;

    irq_status(st);
    checks++;
    if (!st[IRQ_EV0+EV_DONE]) fail($sformatf("%s: no DONE", what));
    all_old = 1;
    all_new = 1;
    for (int c = 0; c < NUM_CH; c++) begin
      read_rank(s, c, 0, got[c]);
      if (got[c] !== prior[c][0]) all_old = 0;
      if (!step_results(got[c], e[c])) all_new = 0;
    end
    checks++;
    if (all_old) begin
      kept_old++;
    end else if (all_new) begin
      took_new++;
    end else begin
      fail($sformatf("%s: the step's results were written in part (%0d store writes)", what, eye_writes));
      for (int c = 0; c < NUM_CH; c++) begin
        $display("ch%0d", c);
        show_codes("seen", got[c]);
        show_codes("before", prior[c][0]);
        show_codes("results", e[c].codes);
      end
    end
    if (tb_trn_top.model_sp !== 2'(tb_trn_top.u_mc.sp))
      fail($sformatf("%s: the pll runs at set point %0d", what, tb_trn_top.model_sp));

    // a cut in command-bus training leaves the dram in it
    if (steps[STEP_CBT]) dram_again();
  endtask

  // cuts of one step swept over the cycles in which its results go to the store
  task automatic result_cut_sweep(int s, logic [NUM_STEPS-1:0] steps, string name);
    longint first;
    longint last;
    int kept_old;
    int took_new;
    string what;
    kept_old = 0;
    took_new = 0;
    result_cut(s, steps, 0, longint'(cfg.trn_deadline), kept_old, took_new, {name, ", whole start"});
    first = eye_write_first;
    last = eye_write_last;
    checks++;
    if (took_new != 1 || eye_writes < 2) fail($sformatf("%s: whole start wrote %0d codes", name, eye_writes));
    $display("%s: %0d store writes from %0d to %0d cycles after the acknowledge", name, eye_writes, first, last);

    for (longint at = first - 8; at <= last + 2; at++) begin
      what = $sformatf("%s, deadline %0d", name, at);
      result_cut(s, steps, 0, at, kept_old, took_new, what);
    end
    checks++;
    if (kept_old == 0 || took_new < 2)
      fail($sformatf("%s: the deadlines missed the writes (%0d unchanged, %0d written)", name, kept_old, took_new));
    for (longint at = first - 8; at <= last + 2; at += 3) begin
      what = $sformatf("%s, acknowledge withdrawn at %0d", name, at);
      result_cut(s, steps, 1, at, kept_old, took_new, what);
    end
    for (longint at = first - 16; at <= last; at += 4) begin
      what = $sformatf("%s, ABORT from %0d", name, at);
      result_cut(s, steps, 2, at, kept_old, took_new, what);
    end
    $display("%s: %0d cuts left the codes, %0d wrote the results", name, kept_old, took_new);
  endtask

  // RDEYE (both channels and lanes, Vref sweep) and CBT of the active and another set point, cut by a deadline,
  // a withdrawn acknowledge and ABORT while the eye finder writes the results
  task automatic test_result_cut();
    cfg.ranks = 2'b01;
    mission_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    train_and_check(1, S_CBT);
    fork
      watch_eye_writes();
    join_none
    result_cut_sweep(0, S_RDEYE, "RDEYE of sp0");
    result_cut_sweep(0, S_CBT, "CBT of sp0");
    result_cut_sweep(1, S_CBT, "CBT of sp1");
    restore(0);
    train_and_check(0, 6'h3f);
  endtask
