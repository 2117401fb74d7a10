  // training start, waited for to its end, with no error expected
  task automatic train(int target, logic [NUM_STEPS-1:0] steps);
    logic [31:0] st;
    logic [31:0] lane_err;
    longint start;
    realtime t0;
    cfg.target_sp = SP_W'(target);
    cfg.steps = steps;
    cfg.start_ranks = cfg.ranks;
    cfg.start_chs = '1;
    trn_write(R_TRAIN, train_word(cfg));
    trn_write(R_IRQ_STATUS, 32'hffff_ffff);
    trn_write(R_LANE_ERR, 32'hffff_ffff);
    start = cycle;
    t0 = $realtime;
    take_counts();
    training_now = 1;
    trn_command(CMD_START);
    trn_wait_low(ST_BUSY, 8_000_000, $sformatf("training of set point %0d", target), 256);
    training_now = 0;
    if (rounds_applied < tb_sys.win_len.size()) rounds_applied = tb_sys.win_len.size();

    // a write-eye result takes the present delay as its reference, and BASE then measures both
    if (steps[STEP_WREYE]) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int l = 0; l < LANES; l++) begin
            ref_d0[target][c][r][l] = ref_measured[c][r][l] ? ref_d[c][r][l] : 0;
            ref_in_use[c][r][l] = 0;
          end
        end
      end
    end
    take_counts();
    trn_read(R_IRQ_STATUS, st);
    trn_read(R_LANE_ERR, lane_err);
    if (!st[IRQ_EV0+EV_DONE]) tb_error($sformatf("training of set point %0d steps %b: no DONE", target, steps));
    if (st[NUM_ERR-1:0] !== '0 || lane_err !== '0) begin
      tb_error($sformatf("training of set point %0d steps %b: IRQ_STATUS %h LANE_ERR %h", target, steps, st,
                         lane_err));
    end
    $display("MEASURE train_time_sp%0d_steps%02h %0d cycles %0.2f us", target, steps, cycle - start,
             ($realtime - t0) / 1us);
  endtask

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic void near(string what, int code, real truth, real tolerance);
    if (abs_real(real'(code) - truth) > tolerance) begin
      tb_error($sformatf("%s: code %0d, truth %0.2f (tolerance %0.1f)", what, code, truth, tolerance));
    end
  endfunction

  // chosen vref against the best of the sweep's grid, by the narrowest width of the group
  function automatic void vref_ok(string what, int chosen, real widths[int]);
    real best;
    best = -1.0;
    foreach (widths[v]) if (widths[v] > best) best = widths[v];
    if (!widths.exists(chosen)) tb_error($sformatf("%s: vref %0d is not on the sweep grid", what, chosen));
    else if (widths[chosen] < best - 1.0)
      tb_error($sformatf("%s: vref %0d gives %0.1f codes, the grid's best gives %0.1f", what, chosen,
                         widths[chosen], best));
  endfunction

  // trained codes of one rank against the channel model's truth
  task automatic check_trained(int s, int c, int r, logic [NUM_STEPS-1:0] steps, tb_codes_t got,
                               real tolerance = 1.0);
    string at;
    tb_sweep_t sw;
    int vrefs[$];
    real widths[int];
    at = $sformatf("sp%0d ch%0d rank %0d", s, c, r);
    if (steps[STEP_CBT]) begin
      near({at, " ca"}, got.ca, tb_sys.u_phy.ca_centre(s, c, r), tolerance);
      near({at, " cs"}, got.cs, tb_sys.u_phy.cs_centre(s, c, r), tolerance);
      sweep_vrefs(cfg.sweep[STEP_CBT], vrefs);
      widths.delete();
      foreach (vrefs[i]) widths[vrefs[i]] = tb_sys.u_phy.ca_width(s, c, r, vrefs[i]);
      if (vrefs.size() > 0) vref_ok({at, " vref_ca"}, int'(got.vref_ca), widths);
    end
    for (int l = 0; l < LANES; l++) begin
      if (steps[STEP_WL]) begin
        sw = cfg.sweep[STEP_WL];
        near($sformatf("%s lane %0d wr_dqs", at, l), got.wr_dqs[l],
             real'(tb_sys.u_phy.wl_first_edge(s, c, r, l, int'(sw.code_start), int'(sw.edge_zeros))
                   + int'($signed(sw.edge_offset))), tolerance);
      end
      if (steps[STEP_GATE]) begin
        sw = cfg.sweep[STEP_GATE];
        near($sformatf("%s lane %0d gate", at, l), got.gate[l],
             real'(tb_sys.u_phy.gate_edge(s, c, r, l) + int'($signed(sw.edge_offset))), tolerance);
      end
      if (steps[STEP_RDEYE]) begin
        for (int b = 0; b < LANE_BITS; b++) begin
          near($sformatf("%s lane %0d bit %0d read", at, l, b), int'(got.rd_dqs[l]) + int'(got.rd_dq[l][b]),
               tb_sys.u_phy.rd_centre(s, c, r, l, b), tolerance);
        end
        sweep_vrefs(cfg.sweep[STEP_RDEYE], vrefs);
        widths.delete();
        foreach (vrefs[i]) begin
          real narrow;
          narrow = 1.0e9;
          for (int b = 0; b < LANE_BITS; b++) begin
            if (tb_sys.u_phy.rd_width(s, c, r, l, b, vrefs[i]) < narrow) narrow = tb_sys.u_phy.rd_width(s, c, r, l, b,
                                                                                                        vrefs[i]);
          end
          widths[vrefs[i]] = narrow;
        end
        if (vrefs.size() > 0) vref_ok($sformatf("%s lane %0d rd_vref", at, l), int'(got.rd_vref[l]), widths);
      end
      if (steps[STEP_WREYE]) begin
        for (int b = 0; b < LANE_BITS; b++) begin
          near($sformatf("%s lane %0d bit %0d write", at, l, b), got.wr_dq[l][b], tb_sys.u_phy.wr_centre(s, c, r, l, b),
               tolerance);
        end
      end
      if (steps[STEP_BASE]) begin
        int device_count;
        longint want;
        device_count = int'(tb_sys.u_phy.osc_value(c, r, cfg.byte_mode ? l : 0));
        want = osc_delay(s, device_count);
        if (longint'(got.d0[l]) != want)
          tb_error($sformatf("%s lane %0d d0 %0d, %0d from the device's count %0d", at, l, got.d0[l], want,
                             device_count));
      end
    end
    if (steps[STEP_WREYE]) begin
      sweep_vrefs(cfg.sweep[STEP_WREYE], vrefs);
      widths.delete();
      foreach (vrefs[i]) begin
        real narrow;
        narrow = 1.0e9;
        for (int l = 0; l < LANES; l++) begin
          for (int b = 0; b < LANE_BITS; b++) begin
            if (tb_sys.u_phy.wr_width(s, c, r, l, b, vrefs[i]) < narrow) narrow = tb_sys.u_phy.wr_width(s, c, r, l, b,
                                                                                                         vrefs[i]);
          end
        end
        widths[vrefs[i]] = narrow;
      end
      if (vrefs.size() > 0) vref_ok({at, " vref_dq"}, int'(got.vref_dq), widths);
    end
  endtask

  // train one set point's steps and check every trained rank, at the ports too when it is active
  task automatic train_and_check(int s, logic [NUM_STEPS-1:0] steps);
    tb_codes_t got;
    tb_codes_t seen;
    logic [31:0] st;
    train(s, steps);
    trn_read(R_STATUS, st);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        read_rank(s, c, r, got);
        check_trained(s, c, r, steps, got);
        trained[s][c][r] = got;
        if (steps[STEP_CBT]) mr12[s][c][r] = got.vref_ca;
        if (steps[STEP_WREYE]) mr14[s][c][r] = got.vref_dq;
        if (int'(st[9:8]) == s) begin
          seen = port_codes(c, r);
          if (seen.ca !== got.ca || seen.cs !== got.cs || seen.wr_dqs !== got.wr_dqs || seen.gate !== got.gate
              || seen.rd_dqs !== got.rd_dqs || seen.rd_vref !== got.rd_vref || seen.rd_dq !== got.rd_dq
              || seen.wr_dq !== got.wr_dq)
            tb_error($sformatf("sp%0d ch%0d rank %0d: codes at the phy ports differ from the store", s, c, r));
        end
      end
    end
  endtask

  // measured delay of a count in 1/16 ps, R / (2 x count) with R the set point's OSC_PS
  function automatic longint osc_delay(int s, int count);
    longint m;
    if (count <= 0) return 0;
    m = (longint'(cfg.sp[s].osc_ps) * 8) / longint'(count);
    return m > 64'hffff ? 64'hffff : m;
  endfunction

  // offset in codes of a drift value against its reference, both in 1/16 ps
  function automatic int offset_codes(int s, longint value, longint reference);
    longint product;
    product = (longint'(cfg.sp[s].code_scale) * (value - reference) + (longint'(1) << 15)) >>> 16;
    return product < -256 ? -256 : product > 255 ? 255 : int'(product);
  endfunction

  function automatic int write_offset(int s, int c, int r, int l);
    if (ref_d0[s][c][r][l] == 0) return 0;
    return offset_codes(s, ref_d[c][r][l], ref_d0[s][c][r][l]);
  endfunction

  function automatic longint abs_long(longint x);
    return x < 0 ? -x : x;
  endfunction

  // Every count of a round taken so far goes through the round's rules, by default those of rounds whose
  // offsets are applied. A count read in a training start belongs to the BASE step.
  function automatic void take_counts(int windows = -1);
    if (windows < 0) windows = rounds_applied;
    while (counts_taken < count_reads.size() && count_reads[counts_taken].window < windows) begin
      count_read_t e;
      e = count_reads[counts_taken++];
      for (int l = 0; l < LANES; l++) begin
        int count;
        longint m;
        longint limit;
        count = int'(e.count[cfg.byte_mode ? l : 0]);
        round_ps[e.ch][e.rank][l] = e.dqs2dq_ps[cfg.byte_mode ? l : 0];
        if (count == 0 || count == 'hffff) continue;
        m = osc_delay(e.sp, count);
        limit = 16 * longint'(cfg.osc_limit);
        if (e.base) begin
          ref_d[e.ch][e.rank][l] = m;
          ref_d0[e.sp][e.ch][e.rank][l] = m;
          ref_measured[e.ch][e.rank][l] = 1;
          ref_held[e.ch][e.rank][l] = 0;
          ref_in_use[e.ch][e.rank][l] = 0;
          continue;
        end
        if (!ref_measured[e.ch][e.rank][l] || abs_long(m - ref_d[e.ch][e.rank][l]) <= limit) begin
          ref_d[e.ch][e.rank][l] = m;
          ref_measured[e.ch][e.rank][l] = 1;
          ref_held[e.ch][e.rank][l] = 0;
        end else if (ref_held[e.ch][e.rank][l] && abs_long(m - ref_candidate[e.ch][e.rank][l]) <= limit) begin
          ref_d[e.ch][e.rank][l] = m;
          ref_held[e.ch][e.rank][l] = 0;
        end else begin
          ref_candidate[e.ch][e.rank][l] = m;
          ref_held[e.ch][e.rank][l] = 1;
          continue;
        end

        // a new offset is taken only when it moves by the threshold
        begin
          int computed;
          int threshold;
          computed = write_offset(e.sp, e.ch, e.rank, l);
          threshold = cfg.osc_threshold == 0 ? 1 : int'(cfg.osc_threshold);
          if (computed - ref_in_use[e.ch][e.rank][l] >= threshold || ref_in_use[e.ch][e.rank][l] - computed >= threshold)
            ref_in_use[e.ch][e.rank][l] = computed;
        end
      end
    end
  endfunction

  // a load computes the offsets of the new set point with no threshold, once for each change
  function automatic void load_offsets(int s);
    if (changes_loaded == changes) return;
    changes_loaded = changes;
    take_counts(load_rounds);
    for (int c = 0; c < NUM_CH; c++)
      for (int r = 0; r < NUM_RANKS; r++)
        for (int l = 0; l < LANES; l++) ref_in_use[c][r][l] = write_offset(s, c, r, l);
  endfunction

  // tracked write code of one bit of the active set point
  function automatic int want_wr_dq(int s, int c, int r, int l, int b);
    return sat_code(int'(trained[s][c][r].wr_dq[l][b]) + ref_in_use[c][r][l]);
  endfunction

  // controller switch from the request port, answered on the response port
  task automatic switch_to(int sp, output longint duration, output bit abort);
    longint start;
    longint limit;
    tb_sys.fc_req_valid <= 1;
    tb_sys.fc_req_sp <= SP_W'(sp);
    @(posedge tb_sys.clk);
    while (tb_sys.fc_req_ready !== 1'b1) @(posedge tb_sys.clk);
    start = cycle;
    tb_sys.fc_req_valid <= 0;
    limit = cycle + 40000;
    abort = 1;
    duration = -1;
    while (tb_sys.fc_rsp_valid !== 1'b1 && cycle < limit) @(posedge tb_sys.clk);
    if (tb_sys.fc_rsp_valid !== 1'b1) begin
      tb_error($sformatf("no response to the switch to set point %0d", sp));
      return;
    end
    abort = tb_sys.fc_rsp_abort;
    duration = cycle - start;
    if (abort) tb_error($sformatf("switch to set point %0d aborted", sp));
    else begin
      active_sp = sp;
      load_offsets(sp);
    end
    @(posedge tb_sys.clk);
    if (int'(tb_sys.clock_sp) != sp && !abort) tb_error($sformatf("clock at set point %0d after the switch to %0d",
                                                                  tb_sys.clock_sp, sp));
  endtask

  bit switch_done;

  // blackout of a switch under traffic, from the last traffic or refresh before it to the first traffic after
  task automatic switch_blackout(int sp, longint idle_cycles, string name);
    longint gap_start;
    longint duration;
    longint first;
    longint limit;
    longint rsp_cycle;
    bit abort;
    switch_done = 0;
    fork
      begin
        switch_to(sp, duration, abort);
        switch_done = 1;
      end
    join_none
    limit = cycle + 40000;
    while (tb_sys.mc_init_start !== 1'b1 && cycle < limit) @(posedge tb_sys.clk);
    gap_start = tb_sys.last_traffic;
    if (tb_sys.refab_last >= 0 && tb_sys.refab_last + longint'(tim_bank[active_sp].rfc_ab) > gap_start)
      gap_start = tb_sys.refab_last + longint'(tim_bank[active_sp].rfc_ab);
    while (tb_sys.fc_rsp_valid !== 1'b1 && cycle < limit) @(posedge tb_sys.clk);
    rsp_cycle = cycle;
    while (tb_sys.last_traffic <= rsp_cycle && cycle < limit + 4000) @(posedge tb_sys.clk);
    while (!switch_done) @(posedge tb_sys.clk);
    if (tb_sys.last_traffic <= rsp_cycle) begin
      tb_error($sformatf("%s: no traffic after the switch", name));
      return;
    end
    first = tb_sys.last_traffic;
    figure(name, first - gap_start, idle_cycles + 64);
  endtask

  // traffic

  function automatic int completed();
    return ref_model.reads_done + ref_model.writes_done;
  endfunction

  function automatic void send(fly_tb_txn t);
    if (t.write) aw_req[t.port].push_back(t);
    else ar_req[t.port].push_back(t);
    sent++;
  endfunction

  task automatic wait_done(longint limit = 40000);
    longint start;
    start = cycle;
    while (completed() < sent && cycle - start < limit) @(posedge tb_sys.clk);
    if (completed() < sent) begin
      tb_error($sformatf("%0d of %0d transactions completed after %0d cycles", completed(), sent, limit));
      ref_model.report_open();
    end
  endtask

  task automatic prefill(logic [AXI_ADDR_W-1:0] base, longint bytes);
    for (longint a = 0; a < bytes; a += 256) begin
      send(fly_tb_txn::create(int'((a / 256) % NUM_PORTS), 1, base + AXI_ADDR_W'(a), 15, 4, BURST_INCR, 0, 0));
    end
    wait_done();
  endtask

  // random bursts from all three ports until stopped
  task automatic background(logic [AXI_ADDR_W-1:0] base, longint span, int max_open, int max_len = 7);
    bg_run = 1;
    bg_active = 1;
    fork
      begin
        while (bg_run) begin
          fly_tb_txn t;
          t = fly_tb_txn::random($urandom_range(NUM_PORTS - 1), $urandom_range(1), base, span, max_len, 1);
          t.id = AXI_ID_W'($urandom_range(0, 11));
          t.qos = 4'($urandom_range(0, map_cfg.qos_thr - 1));
          t.lock = 0;
          send(t);
          while (bg_run && sent - completed() >= max_open) @(posedge tb_sys.clk);
        end
        bg_active = 0;
      end
    join_none
  endtask

  task automatic background_stop();
    bg_run = 0;
    while (bg_active) @(posedge tb_sys.clk);
    wait_done();
  endtask

  task automatic enable_traffic();
    mc_write(REG_CTRL, 32'h1);
  endtask

  // every tracking round since a window index against its budget
  task automatic round_budgets(int first, string tag);
    for (int i = first; i < tb_sys.win_len.size(); i++) begin
      int s;
      if (!tb_sys.win_osc[i]) continue;
      s = tb_sys.win_sp[i];
      figure($sformatf("osc_round_window_%s_%0d_sp%0d", tag, i, s), tb_sys.win_len[i],
             longint'(cfg.sp[s].guard) + longint'(cfg.sp[s].osc_run) + longint'(cfg.sp[s].t_osco) + 64);
    end
  endtask

  // unit's own cycles of every frequency change since an index
  task automatic switch_budgets(int first, string tag);
    for (int i = first; i < tb_sys.fc_own.size(); i++) begin
      figure($sformatf("fc_unit_cycles_%s_%0d_to_sp%0d", tag, i, tb_sys.fc_target[i]), tb_sys.fc_own[i], 128);
    end
  endtask
