  // CBT patterns of channel 0, timed from the rise of the acknowledge of their window
  longint status_patterns[$];

  // The watcher is forked by its tests, not declared as an always block, because a new static process ahead
  // of the test's initial block would change the random seeds of every other test of this bench.
  task automatic watch_patterns();
    forever begin
      @(posedge tb_trn_top.clk);
      if (tb_trn_top.phy_cmd_valid[0] === 1'b1 && tb_trn_top.phy_prim[0] == PRIM_CBT_PAT)
        status_patterns.push_back(tb_trn_top.u_mc.edge_n - tb_trn_top.u_mc.last_ack_rise);
    end
  endtask

  typedef struct {
    logic [31:0] width;
    logic [31:0] vref;
    logic [31:0] lane_err;
    logic [31:0] irq;
  } eye_status_t;

  task automatic read_eye_status(output eye_status_t st);
    reg_read(R_EYE_WIDTH, st.width);
    reg_read(R_EYE_VREF, st.vref);
    reg_read(R_LANE_ERR, st.lane_err);
    reg_read(R_IRQ_STATUS, st.irq);
  endtask

  function automatic string show_eye_status(eye_status_t st);
    return $sformatf("EYE_WIDTH %h EYE_VREF %h LANE_ERR %h IRQ_STATUS %h", st.width, st.vref, st.lane_err, st.irq);
  endfunction

  // CBT sweep around the CA and CS eyes with a Vref sweep of three points
  task automatic status_cfg();
    cfg.ranks = 2'b01;
    mission_cfg();
    cfg.sweep[STEP_CBT] = '{code_start: 60, code_end: 200, code_step: 1, vref_en: 1, vref_start: 30,
                            vref_end: 90, vref_step: 30, repeats: 1, min_width: 8, edge_zeros: 4,
                            edge_offset: 0};
  endtask

  // set point 0 trained, CBT of set point 1, and the lane 1 bits of LANE_ERR.EYE set by a closed read bit
  task automatic status_bring_up();
    status_cfg();
    bring_up();
    train_and_check(0, 6'h3f);
    train_and_check(1, S_CBT);
    for (int c = 0; c < NUM_CH; c++) tb_trn_top.u_phy.fault_closed_eye(trn_phy_pkg::PATH_RD, 0, c, 0, 1, 4);
    train_and_check(0, S_RDEYE);
    tb_trn_top.u_phy.clear_faults();
  endtask

  // EYE_WIDTH and EYE_VREF of a read eye of set point 0, against the reference and all non-zero, with the
  // errors and the lane 0 bits of LANE_ERR cleared
  task automatic status_prior(output eye_status_t earlier, input string what);
    tb_codes_t codes[NUM_CH];
    expect_t e;
    for (int c = 0; c < NUM_CH; c++) read_rank(0, c, 0, codes[c]);
    train(0, S_RDEYE, 2'b01);
    reg_write(R_LANE_ERR, 32'h0000_0f05);
    reg_write(R_IRQ_STATUS, 32'hffff_ffff);
    read_eye_status(earlier);
    checks++;
    for (int c = 0; c < NUM_CH; c++) begin
      e = ref_start(0, c, 0, S_RDEYE, codes[c]);
      for (int l = 0; l < LANES; l++) begin
        if (int'(earlier.width[8*(2*c+l)+:8]) != e.width[l] || int'(earlier.vref[8*(2*c+l)+:8]) != e.vref[l])
          fail($sformatf("%s, prior read eye: EYE_WIDTH/EYE_VREF of ch%0d lane %0d %0d/%0d, expected %0d/%0d", what,
                         c, l, earlier.width[8*(2*c+l)+:8], earlier.vref[8*(2*c+l)+:8], e.width[l], e.vref[l]));
      end
    end
    for (int i = 0; i < 2 * NUM_CH; i++) begin
      if (earlier.width[8*i+:8] == '0 || earlier.vref[8*i+:8] == '0)
        fail($sformatf("%s: prior state has a zero byte, %s", what, show_eye_status(earlier)));
    end
    if (earlier.lane_err !== 32'h0000_000a || earlier.irq[NUM_ERR-1:0] !== '0)
      fail($sformatf("%s: prior state %s, expected LANE_ERR 0000000a and no error", what,
                     show_eye_status(earlier)));
  endtask

  // Channel 0's CA eye of set point s, narrowed below MIN_WIDTH at every Vref around the CA code of the
  // active set point. Set point s stores the same code, so the CS sweep holds CA inside the eye on either
  // reading of which code it holds, and every DRAM command passes.
  task automatic narrow_ca(int s);
    logic [63:0] w;
    int held;
    win_read(0, 0, 0, CW_CA, w);
    held = int'(w[7:0]);
    tb_trn_top.u_phy.set_eye(trn_phy_pkg::PATH_CA, s, 0, 0, 0, 0, real'(held),
                             real'(cfg.sweep[STEP_CBT].min_width) - 2.0);
    if (s != 0) begin
      win_read(s, 0, 0, CW_CA, w);
      w[7:0] = 8'(held);
      win_write(s, 0, 0, CW_CA, w);
    end
    $display("sp%0d ch0: CA eye narrowed to %0d codes around %0d", s, cfg.sweep[STEP_CBT].min_width - 2, held);
  endtask

  // a whole CBT start of set point s, whose pattern times place the deadlines
  task automatic status_measure(int s, output longint at[$]);
    int ca_total;
    int cs_total;
    ca_total = sweep_points(cfg.sweep[STEP_CBT], 1);
    cs_total = sweep_points(cfg.sweep[STEP_CBT], 0);
    status_patterns.delete();
    train(s, S_CBT, 2'b01);
    at = status_patterns;
    checks++;
    if (at.size() != ca_total + cs_total)
      fail($sformatf("CBT of sp%0d: %0d patterns, expected %0d CA and %0d CS", s, at.size(), ca_total, cs_total));
    else
      $display("CBT of sp%0d: CA sweep from %0d to %0d, CS sweep from %0d to %0d cycles after the acknowledge", s,
               at[0], at[ca_total-1], at[ca_total], at[at.size()-1]);
    for (int c = 0; c < NUM_CH; c++) read_rank(s, c, 0, trained[s][c][0]);
  endtask

  // One CBT start of set point s on rank 0 of both channels, cut by ABORT (how 0), by the deadline (how 1) or
  // by a withdrawn acknowledge (how 2) after `after` patterns: `cut_at` cycles after the acknowledge, or with
  // cut_at below 0, as soon as the last of them goes out. The store, EYE_WIDTH, EYE_VREF, LANE_ERR and the
  // EYE error must be as before the start.
  task automatic status_cut(int s, int how, int after, longint cut_at, longint at[$], string what);
    eye_status_t earlier;
    eye_status_t now_st;
    logic [NUM_ERR-1:0] want;
    int ca_total;
    ca_total = sweep_points(cfg.sweep[STEP_CBT], 1);

    status_prior(earlier, what);
    snapshot(s);
    cfg.steps = S_CBT;
    cfg.target_sp = SP_W'(s);
    cfg.start_ranks = 2'b01;
    cfg.start_chs = 2'b11;
    reg_write(R_TRAIN, train_word(cfg));
    if (how == 1) reg_write(R_TRN_DEADLINE, 32'((cut_at < 0) ? at[after-1] + 4 : cut_at));
    status_patterns.delete();
    pll_moves_expected = 1;
    command(CMD_START);
    if (how != 1) begin
      if (cut_at < 0) begin
        while (status_patterns.size() < after) @(posedge tb_trn_top.clk);
      end else begin
        wait (tb_trn_top.mc_phyupd_ack === 1'b1);
        while (tb_trn_top.u_mc.edge_n - tb_trn_top.u_mc.last_ack_rise < cut_at) @(posedge tb_trn_top.clk);
      end
      if (how == 0) command(CMD_ABORT);
      else tb_trn_top.u_mc.upd_withdraw_now = 1;
    end
    wait_idle(ST_BUSY, 400000, what, 16);
    wait (tb_trn_top.mc_phyupd_req === 1'b0);
    tb_trn_top.u_mc.upd_withdraw_now = 0;
    pll_moves_expected = 0;
    if (how == 1) reg_write(R_TRN_DEADLINE, cfg.trn_deadline);
    cycles(200);

    note($sformatf("%s: %0d CA and %0d CS patterns", what, ca_total, status_patterns.size() - ca_total));
    checks++;
    if (status_patterns.size() != after)
      fail($sformatf("%s: cut after %0d patterns, meant after %0d", what, status_patterns.size(), after));
    if (tb_trn_top.model_sp !== 2'(tb_trn_top.u_mc.sp))
      fail($sformatf("%s: the pll runs at set point %0d", what, tb_trn_top.model_sp));

    // status as before, with the cut's own error and DONE
    read_eye_status(now_st);
    want = (how == 1) ? err_bit(ERR_DEADLINE) : (how == 2) ? err_bit(ERR_WITHDRAW) : '0;
    checks++;
    if (now_st.irq[NUM_ERR-1:0] !== want || !now_st.irq[IRQ_EV0+EV_DONE])
      fail($sformatf("%s: IRQ_STATUS %h, expected DONE and error bits %b", what, now_st.irq, want));
    checks++;
    if (now_st.width !== earlier.width || now_st.vref !== earlier.vref || now_st.lane_err !== earlier.lane_err)
      fail($sformatf("%s: status changed by the cut step, %s, was %s", what, show_eye_status(now_st),
                     show_eye_status(earlier)));

    // every stored code of the rank, word 7 included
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

    // the cut leaves the dram in command-bus training
    dram_again();
  endtask

  // CBT of the active set point and of set point 1, cut in its CS sweep in one way, first with every eye
  // open and then with channel 0's CA eye too narrow for MIN_WIDTH
  task automatic test_cut_status(int how);
    string how_name[3] = '{"ABORT", "deadline", "withdrawal"};
    int ca_total;
    int cs_total;
    status_bring_up();
    ca_total = sweep_points(cfg.sweep[STEP_CBT], 1);
    cs_total = sweep_points(cfg.sweep[STEP_CBT], 0);
    fork
      watch_patterns();
    join_none
    for (int narrow = 0; narrow < 2; narrow++) begin
      if (narrow) begin
        narrow_ca(0);
        narrow_ca(1);
      end
      for (int s = 0; s < 2; s++) begin
        longint at[$];
        int cuts[4];
        string what;
        status_measure(s, at);

        // at the last CA pattern, then half way to the next pattern
        cuts = '{ca_total, ca_total, ca_total + 2, ca_total + cs_total - 1};
        foreach (cuts[i]) begin
          longint cut_at;
          cut_at = (i == 0) ? -1 : (at[cuts[i]-1] + at[cuts[i]]) / 2;
          what = $sformatf("CBT of sp%0d%s, %s %s %0d CS patterns", s, narrow ? " with a narrow CA eye" : "",
                           how_name[how], (i == 0) ? "at once after" : $sformatf("at cycle %0d after", cut_at),
                           cuts[i] - ca_total);
          status_cut(s, how, cuts[i], cut_at, at, what);
        end
      end
    end
  endtask

  // The same steps uncut: codes against the reference, EYE_WIDTH and EYE_VREF from the CS sweep, and the EYE
  // error with LANE_ERR bit 2 x channel where the CA sweep found no eye. The CS sweep runs at the chosen VrefCA
  // with no Vref sweep of its own, so EYE_VREF reads 0.
  task automatic test_cut_status_whole();
    status_bring_up();
    for (int narrow = 0; narrow < 2; narrow++) begin
      if (narrow) begin
        narrow_ca(0);
        narrow_ca(1);
      end
      for (int s = 0; s < 2; s++) begin
        eye_status_t earlier;
        eye_status_t now_st;
        expect_t e;
        tb_codes_t got;
        logic [3:0] eye_lanes;
        string what;
        what = $sformatf("whole CBT of sp%0d%s", s, narrow ? " with a narrow CA eye" : "");
        status_prior(earlier, what);
        snapshot(s);
        train(s, S_CBT, 2'b01);
        read_eye_status(now_st);
        $display("%s: %s", what, show_eye_status(now_st));
        eye_lanes = '0;
        for (int c = 0; c < NUM_CH; c++) begin
          eye_t cs_eye;
          int width;
          e = ref_start(s, c, 0, S_CBT, prior[c][0]);
          read_rank(s, c, 0, got);
          check_rank(what, s, c, 0, S_CBT, got, e);
          trained[s][c][0] = got;
          if (s == tb_trn_top.u_mc.sp) check_tracked(s, c, 0, got, what);
          eye_lanes[2*c] = e.lane_err[0];
          cs_eye = ref_eye(tb_trn_top.u_phy.cs_centre(s, c, 0), tb_trn_top.u_phy.cs_width(s, c, 0, e.vref[0] & 8'h7f),
                           cfg.sweep[STEP_CBT]);
          width = eye_ok(cs_eye, cfg.sweep[STEP_CBT]) ? cs_eye.width : 0;
          for (int l = 0; l < LANES; l++) begin
            checks++;
            if (int'(now_st.width[8*(2*c+l)+:8]) != width || now_st.vref[8*(2*c+l)+:8] !== '0)
              fail($sformatf("%s: EYE_WIDTH/EYE_VREF of ch%0d lane %0d %0d/%0d, expected the CS sweep's %0d/0", what,
                             c, l, now_st.width[8*(2*c+l)+:8], now_st.vref[8*(2*c+l)+:8], width));
          end
        end
        checks++;
        if (eye_lanes !== 4'(narrow))
          fail($sformatf("%s: the reference finds CA eyes %b", what, eye_lanes));
        if (now_st.irq[NUM_ERR-1:0] !== (eye_lanes != '0 ? err_bit(ERR_EYE) : '0) || !now_st.irq[IRQ_EV0+EV_DONE])
          fail($sformatf("%s: IRQ_STATUS %h, expected DONE%s", what, now_st.irq, eye_lanes != '0 ? " and EYE" : ""));
        if (now_st.lane_err !== (32'h0000_000a | 32'(eye_lanes)))
          fail($sformatf("%s: LANE_ERR %h, expected %h", what, now_st.lane_err, 32'h0000_000a | 32'(eye_lanes)));
      end
    end
  endtask
