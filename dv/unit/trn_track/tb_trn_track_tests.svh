// directed and random tests, picked by +TEST

localparam logic [NUM_CH-1:0][NUM_RANKS-1:0] ALL_RANKS = '1;

task automatic set_die(input int c, input int r, input int l, input int base, input int k, input int count);
  store_q[c][r].base[l] = CNT_W'(base);
  store_q[c][r].k[l]    = K_W'(k);
  ref_q[c][r].base[l]   = CNT_W'(base);
  ref_q[c][r].k[l]      = K_W'(k);
  die_count[c][r][l]    = count;
endtask

// every die at k = 1.0 and its count on its base, so a change equals base - count
task automatic still_dies();
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) set_die(c, r, l, 1000, 4096, 1000);
endtask

task automatic set_wr_dq(input int c, input int r, input int l, input int code);
  for (int b = 0; b < LANE_BITS; b++) begin
    store_q[c][r].wr_dq[l][b] = CODE_W'(code + b % 2);
    ref_q[c][r].wr_dq[l][b]   = CODE_W'(code + b % 2);
  end
endtask

function automatic void expect_equal(input string what, input int got, input int expected);
  if (got != expected) fail($sformatf("%s: %0d, expected %0d", what, got, expected));
endfunction

task automatic test_osc_count();
  still_dies();
  set_die(0, 0, 0, 1000, 4096, 0);
  set_die(0, 1, 1, 1000, 4096, 16'hffff);
  set_die(1, 0, 0, 1000, 4096, 990);
  run_round(ALL_RANKS, 1'b0);
  check_results("count");
  expect_equal("count errors", got_err_count, 2);
  expect_equal("round writes", got_round_writes, 1);
endtask

task automatic test_osc_limit();
  u_cfg_if.cfg.osc_limit = DELTA_W'(50);
  still_dies();
  set_die(0, 0, 0, 1000, 4096, 900);
  set_die(0, 0, 1, 1000, 4096, 1100);
  set_die(1, 1, 0, 1000, 4096, 950);
  set_die(1, 1, 1, 1000, 4096, 1051);
  run_round(ALL_RANKS, 1'b0);
  check_results("limit");
  expect_equal("limit errors", got_err_limit, 3);
  expect_equal("round writes", got_round_writes, 1);
endtask

task automatic test_osc_below();
  u_cfg_if.cfg.osc_threshold = DELTA_W'(8);
  still_dies();
  set_die(0, 0, 0, 1000, 4096, 995);
  set_die(0, 0, 1, 1000, 4096, 1007);
  set_die(0, 1, 0, 1000, 4096, 992);
  set_die(0, 1, 1, 1000, 4096, 1008);
  set_die(1, 0, 0, 1000, 1000, 996);
  run_round(ALL_RANKS, 1'b0);
  check_results("threshold 8");
  expect_equal("round writes", got_round_writes, 2);

  // a small negative product still shifts down to -1, and the two lanes moved above move back
  u_cfg_if.cfg.osc_threshold = DELTA_W'(1);
  still_dies();
  set_die(1, 1, 1, 1000, 1000, 1004);
  run_round(ALL_RANKS, 1'b0);
  check_results("threshold 1");
  expect_equal("round writes", got_round_writes, 5);
  expect_equal("write dq", int'(store_q[1][1].wr_dq[1][0]), int'(ref_q[1][1].wr_dq[1][0]));
endtask

task automatic test_osc_k_zero();
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) set_die(c, r, l, 1000, 0, (c + r + l) % 2 == 0 ? 0 : 700);
  run_round(ALL_RANKS, 1'b0);
  check_results("k zero");
  expect_equal("round writes", got_round_writes, 0);
  expect_equal("count errors", got_err_count, 0);
endtask

task automatic test_osc_x16();
  u_cfg_if.cfg.byte_mode = 1'b0;
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      set_die(c, r, 0, 1000 + 100 * r, 4096, 1000 - 10 * (c + 1));
      set_die(c, r, 1, 1020, 8192, 5);
    end
  end
  run_round(ALL_RANKS, 1'b0);
  check_results("x16");
  expect_equal("round writes", got_round_writes, 8);
endtask

task automatic test_osc_byte();
  u_cfg_if.cfg.byte_mode = 1'b1;
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      set_die(c, r, 0, 3000, 4096, 3000 - 3 - c - r);
      set_die(c, r, 1, 3000, 4096, 3000 + 9 + c + r);
    end
  end
  run_round(ALL_RANKS, 1'b0);
  check_results("byte mode");
  expect_equal("round writes", got_round_writes, 8);
endtask

task automatic test_osc_two_dies();
  int before0;
  int before1;
  u_cfg_if.cfg.byte_mode = 1'b1;
  still_dies();
  set_die(0, 1, 0, 2000, 1024, 1980);
  set_die(0, 1, 1, 500, 16384, 495);
  before0 = int'(store_q[0][1].wr_dq[0][0]);
  before1 = int'(store_q[0][1].wr_dq[1][0]);
  run_round(ALL_RANKS, 1'b0);
  check_results("two dies");
  expect_equal("die 0 code", int'(store_q[0][1].wr_dq[0][0]), before0 + 5);
  expect_equal("die 1 code", int'(store_q[0][1].wr_dq[1][0]), before1 + 20);
endtask

task automatic test_osc_base();
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) set_die(c, r, l, 0, 4096, 1500 + 37 * c + 11 * r + 3 * l);
  die_count[0][1][0] = 0;
  die_count[1][0][1] = 16'hffff;
  run_round(ALL_RANKS, 1'b1);
  check_results("bad base counts");
  expect_equal("base writes", got_round_writes, 6);
  expect_equal("count errors", got_err_count, 2);
  expect_equal("kept base", int'(store_q[0][1].base[0]), 0);

  die_count[0][1][0] = 1500 + 11;
  die_count[1][0][1] = 1500 + 37 + 3;
  run_round(ALL_RANKS, 1'b1);
  check_results("base round");
  expect_equal("base count", int'(store_q[1][1].base[1]), 1500 + 37 + 11 + 3);
  expect_equal("base writes", got_round_writes, 14);

  // the same counts against the new base change nothing
  run_round(ALL_RANKS, 1'b0);
  check_results("same counts");
  expect_equal("round writes", got_round_writes, 14);

  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) die_count[c][r][l] -= 6;
  run_round(ALL_RANKS, 1'b0);
  check_results("drift after base");
  expect_equal("round writes", got_round_writes, 22);
endtask

task automatic test_osc_clamp();
  still_dies();
  set_wr_dq(0, 0, 0, 250);
  set_die(0, 0, 0, 1000, 4096, 980);
  set_wr_dq(1, 1, 1, 5);
  set_die(1, 1, 1, 1000, 4096, 1020);
  set_die(1, 0, 1, 1000, 4096, 990);
  run_round(ALL_RANKS, 1'b0);
  check_results("clamp");
  expect_equal("clamp errors", got_err_clamp, 2);
  expect_equal("clamped code", int'(store_q[0][0].wr_dq[0][1]), 255);
  expect_equal("clamped code", int'(store_q[1][1].wr_dq[1][0]), 0);
endtask

task automatic test_osc_abort();
  int taken;
  still_dies();
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) die_count[c][r][l] = 970;

  // results held by the store when the sequencer aborts
  ready_pct = 0;
  round_start(ALL_RANKS, 1'b0);
  round_reads(ALL_RANKS, 1'b0);
  u_trk_if.osc_end = 1'b1;
  @(negedge clk);
  u_trk_if.osc_end = 1'b0;
  wait_cycles(6);
  if (!u_code_if.valid) fail("no round write waiting");
  ready_pct = 100;
  ready     = 1'b1;
  u_trk_if.osc_abort = 1'b1;
  @(negedge clk);
  u_trk_if.osc_abort = 1'b0;
  wait_cycles(30);
  expect_equal("round writes after abort", got_round_writes, 0);
  if (u_trk_if.osc_done) fail("osc_done after abort");

  // an abort in the middle of the writes keeps those already taken
  ready_pct = 40;
  round_start(ALL_RANKS, 1'b0);
  round_reads(ALL_RANKS, 1'b0);
  u_trk_if.osc_end = 1'b1;
  @(negedge clk);
  u_trk_if.osc_end = 1'b0;
  while (got_round_writes < 3) @(negedge clk);
  taken = got_round_writes;
  u_trk_if.osc_abort = 1'b1;
  @(negedge clk);
  u_trk_if.osc_abort = 1'b0;
  wait_cycles(30);
  expect_equal("round writes after a late abort", got_round_writes, taken);

  // the next round runs in full, against the changes that the store took before the abort
  ready_pct = 70;
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        ref_q[c][r].wr_dq[l]       = store_q[c][r].wr_dq[l];
        ref_q[c][r].osc_applied[l] = store_q[c][r].osc_applied[l];
      end
    end
  end
  run_round(ALL_RANKS, 1'b0);
  check_results("after abort");
endtask

// a drift that holds still moves the codes once, and each later round adds only the difference
task automatic test_osc_steady();
  int code0;
  int code1;
  still_dies();
  set_die(0, 0, 0, 1000, 4096, 990);
  set_die(0, 0, 1, 1000, 8192, 995);
  store_q[0][0].osc_applied[1] = APPLIED_W'(7);
  ref_q[0][0].osc_applied[1]   = APPLIED_W'(7);
  code0 = int'(store_q[0][0].wr_dq[0][0]);
  code1 = int'(store_q[0][0].wr_dq[1][0]);
  for (int round = 0; round < 4; round++) begin
    run_round(ALL_RANKS, 1'b0);
    check_results($sformatf("steady drift, round %0d", round));
    expect_equal("lane 0 code", int'(store_q[0][0].wr_dq[0][0]), code0 + 10);
    expect_equal("lane 1 code", int'(store_q[0][0].wr_dq[1][0]), code1 + 3);
    expect_equal("lane 0 applied", int'($signed(store_q[0][0].osc_applied[0])), 10);
    expect_equal("lane 1 applied", int'($signed(store_q[0][0].osc_applied[1])), 10);
  end
  expect_equal("round writes", got_round_writes, 2);

  // more drift moves the lane by the difference only
  die_count[0][0][0] = 985;
  run_round(ALL_RANKS, 1'b0);
  check_results("more drift");
  expect_equal("lane 0 code", int'(store_q[0][0].wr_dq[0][0]), code0 + 15);
  expect_equal("lane 0 applied", int'($signed(store_q[0][0].osc_applied[0])), 15);

  // a difference under the threshold is not written and not counted as applied
  u_cfg_if.cfg.osc_threshold = DELTA_W'(4);
  die_count[0][0][0] = 982;
  run_round(ALL_RANKS, 1'b0);
  check_results("under the threshold");
  expect_equal("lane 0 code", int'(store_q[0][0].wr_dq[0][0]), code0 + 15);
  expect_equal("lane 0 applied", int'($signed(store_q[0][0].osc_applied[0])), 15);
  expect_equal("round writes", got_round_writes, 3);

  // the drift goes away and both lanes return to their trained codes
  u_cfg_if.cfg.osc_threshold = DELTA_W'(1);
  die_count[0][0][0] = 1000;
  die_count[0][0][1] = 1000;
  run_round(ALL_RANKS, 1'b0);
  check_results("drift gone");
  expect_equal("lane 0 code", int'(store_q[0][0].wr_dq[0][0]), code0);
  expect_equal("lane 1 code", int'(store_q[0][0].wr_dq[1][0]), code1 - 7);
  expect_equal("lane 0 applied", int'($signed(store_q[0][0].osc_applied[0])), 0);
  expect_equal("round writes", got_round_writes, 5);

  // a base round starts the sum again from the new base
  die_count[0][0][0] = 990;
  run_round(ALL_RANKS, 1'b0);
  run_round(ALL_RANKS, 1'b1);
  check_results("base after drift");
  expect_equal("lane 0 applied", int'($signed(store_q[0][0].osc_applied[0])), 0);
  run_round(ALL_RANKS, 1'b0);
  check_results("same counts after the base");
  expect_equal("lane 0 code", int'(store_q[0][0].wr_dq[0][0]), code0 + 10);
endtask

task automatic test_sr_round();
  u_cfg_if.cfg.osc_en = 1'b1;
  mc_command(0, CMD_SRE, 2'b10);
  mc_command(1, CMD_SRE, 2'b11);
  wait_cycles(2);
  if (u_trk_if.sr != 4'b1110) fail($sformatf("rank state %b after entry", u_trk_if.sr));
  expect_no_osc_req(20, "self-refresh entry");

  // a command that is not valid changes nothing
  u_mon_if.mc_cmd[0] = CMD_SRX;
  u_mon_if.mc_cs[0]  = 2'b10;
  wait_cycles(2);
  u_mon_if.mc_cmd[0] = CMD_NOP;
  u_mon_if.mc_cs[0]  = '0;
  if (u_trk_if.sr != 4'b1110) fail("rank state changed by a command that was not valid");
  expect_no_osc_req(10, "invalid command");

  mc_command(0, CMD_SRX, 2'b10);
  expect_osc_req(0, 3, "exit");
  if (u_trk_if.sr != 4'b1100) fail($sformatf("rank state %b after exit", u_trk_if.sr));
  still_dies();
  set_die(0, 1, 0, 1000, 4096, 990);
  set_die(1, 1, 0, 1000, 4096, 900);
  run_round(awake_ranks(), 1'b0);
  check_results("after exit");
  expect_equal("round writes", got_round_writes, 1);

  // without oscillator tracking an exit requests nothing
  u_cfg_if.cfg.osc_en = 1'b0;
  mc_command(1, CMD_SRX, 2'b01);
  expect_no_osc_req(20, "exit with tracking off");
  if (u_trk_if.sr != 4'b1000) fail($sformatf("rank state %b", u_trk_if.sr));
endtask

task automatic test_sr_skip();
  mc_command(1, CMD_SRE, 2'b10);
  wait_cycles(2);
  still_dies();
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) die_count[c][r][l] = 990;
  round_start(awake_ranks(), 1'b0);
  round_reads(awake_ranks(), 1'b1);
  round_finish(4'b0111, 1'b0, 1'b0);
  check_results("rank in self-refresh");
  expect_equal("round writes", got_round_writes, 6);
endtask

task automatic test_votes();
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(3);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(5);
  traffic_on = 1'b1;
  votes_on   = 1'b1;
  read_pct   = 30;
  wait_cycles(1500);
  late_pct = 30;
  wait_cycles(1000);
  u_cfg_if.cfg.rd_en = 1'b0;
  wait_cycles(300);
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_threshold = VOTE_W'(1);
  late_pct = 50;
  wait_cycles(1000);
  u_cfg_if.cfg.gate_threshold = '0;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(200);
  wait_cycles(500);
  drain("votes");
  if (steps_applied < 50) fail($sformatf("only %0d steps applied", steps_applied));
endtask

task automatic test_vote_saturate();
  // counters run into their limits with the steps disabled
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = '0;
  u_cfg_if.cfg.gate_threshold = '0;
  late_pct = 100;
  vote_pct = 50;
  votes_on = 1'b1;
  wait_cycles(2000);
  if (steps_raised != 0) fail("step raised with the thresholds at zero");

  // a late vote at +127 and an early one at -128 cross at once
  u_cfg_if.cfg.vote_threshold = VOTE_W'(100);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(128);
  wait_cycles(60);
  votes_on = 1'b0;
  if (steps_raised < 2 * NUM_CH * NUM_RANKS * LANES) fail($sformatf("only %0d steps raised", steps_raised));
  drain("saturated votes");
endtask

task automatic test_sp_change();
  int applied;
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gap_timeout    = GAP_TIMEOUT_W'(500);
  busy_hold = 100000;
  votes_on  = 1'b1;
  wait_cycles(80);
  votes_on = 1'b0;
  applied  = steps_applied;
  if (pending_steps() == 0) fail("no step pending");

  // the store loads another set point: the old steps must not reach its codes
  active_sp = SP_W'(1);
  busy_hold = 0;
  wait_cycles(2);
  if (pending_steps() != 0) fail("reference steps left after the change");
  wait_cycles(40);
  expect_equal("steps applied after the change", steps_applied, applied);

  // the loops go on at the new set point
  traffic_on = 1'b1;
  votes_on   = 1'b1;
  wait_cycles(1000);
  drain("set point change");
  if (steps_applied == applied) fail("no step at the new set point");
endtask

task automatic test_step_gap();
  int applied;

  // channel 0 codes at the ends of their range, so its steps clamp
  for (int r = 0; r < NUM_RANKS; r++) begin
    for (int l = 0; l < LANES; l++) begin
      store_q[0][r].rd_dqs[l] = CODE_W'(CODE_MAX);
      store_q[0][r].gate[l]   = '0;
      ref_q[0][r].rd_dqs[l]   = CODE_W'(CODE_MAX);
      ref_q[0][r].gate[l]     = '0;
    end
  end
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(2);
  busy_hold = 400;
  votes_on  = 1'b1;
  wait_cycles(60);
  votes_on = 1'b0;
  applied  = steps_applied;
  wait_cycles(300);
  if (steps_applied != applied) fail("a step applied with no gap");
  if (pending_steps() == 0) fail("no step pending");
  ready_pct = 100;
  while (busy_hold > 0 || u_mon_if.rd_inflight != '0) @(negedge clk);
  wait_cycles(4 * NUM_CH * NUM_RANKS * LANES * LOOPS);
  if (pending_steps() != 0) fail("steps still pending in a gap");
  if (u_trk_if.rd_req) fail("read request with no gap timeout");
  drain("step gap");
  if (got_err_clamp == 0) fail("no clamped step");
endtask

task automatic test_step_window();
  int waited;
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(3);
  u_cfg_if.cfg.gap_timeout    = GAP_TIMEOUT_W'(40);
  busy_hold = 100000;
  votes_on  = 1'b1;
  wait_cycles(30);
  votes_on = 1'b0;
  if (pending_steps() == 0) fail("no step pending");
  waited = 0;
  while (!u_trk_if.rd_req && waited < 100) begin
    @(negedge clk);
    waited++;
  end
  if (!u_trk_if.rd_req) fail("no rd_req");
  wait_cycles(20);
  if (!u_trk_if.rd_req) fail("rd_req dropped before go");
  run_window();
  wait_cycles(2);
  if (u_trk_if.rd_req) fail("rd_req after the window");
  if (pending_steps() != 0) fail("steps left after the window");
  busy_hold = 0;
  drain("step window");
endtask

// steps made overdue by reads with no gap
task automatic overdue_steps();
  int waited;
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gap_timeout    = GAP_TIMEOUT_W'(40);
  busy_hold = 100000;
  votes_on  = 1'b1;
  wait_cycles(30);
  votes_on = 1'b0;
  if (pending_steps() == 0) fail("no step pending");
  waited = 0;
  while (!u_trk_if.rd_req && waited < 100) begin
    @(negedge clk);
    waited++;
  end
  if (!u_trk_if.rd_req) fail("no rd_req");
endtask

// a read-step window cut before its steps land: no done afterwards, and a new request
task automatic test_step_cut();
  overdue_steps();
  ready_pct = 0;
  busy_hold = 0;
  while (u_mon_if.rd_inflight != '0) @(negedge clk);
  owner = 1'b1;
  wait_cycles(2);
  window_busy    = 1'b1;
  u_trk_if.rd_go = 1'b1;
  ref_flush_start();
  @(negedge clk);
  u_trk_if.rd_go = 1'b0;
  wait_cycles(8);
  if (u_trk_if.rd_done) fail("rd_done with no step applied");
  if (pending_steps() == 0) fail("steps applied with the store not ready");
  owner = 1'b0;
  busy_hold = 100000;
  @(negedge clk);
  window_busy = 1'b0;
  ready_pct   = 100;
  for (int i = 0; i < 10 && !u_trk_if.rd_req; i++) @(negedge clk);
  if (!u_trk_if.rd_req) fail("no read request after the cut window");

  // gaps apply the steps outside a window, and the sequencer gets no done for the cut one
  busy_hold = 0;
  for (int i = 0; i < 200; i++) begin
    if (u_trk_if.rd_done) fail("rd_done after the window was cut");
    @(negedge clk);
  end
  if (pending_steps() != 0) fail("steps left after the gaps");
  if (u_trk_if.rd_req) fail("read request with no step left");

  // the next window runs in full
  overdue_steps();
  run_window();
  if (pending_steps() != 0) fail("steps left after the window");
  busy_hold = 0;
  drain("step cut");
endtask

// a gap that applies the overdue steps first withdraws the request
task automatic test_step_withdraw();
  int waited;
  overdue_steps();
  wait_cycles(20);
  if (!u_trk_if.rd_req) fail("rd_req dropped with the steps overdue");
  ready_pct = 100;
  busy_hold = 0;
  waited    = 0;
  while (pending_steps() != 0 && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  wait_cycles(2);
  if (u_trk_if.rd_req) fail("read request left with no step pending");
  drain("step withdraw");
endtask

// votes of the unit's own reads, while it owns the bus, are not counted
task automatic test_vote_owner();
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(3);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(3);
  ready_pct = 100;
  late_pct  = 100;
  vote_pct  = 50;
  owner     = 1'b1;
  votes_on  = 1'b1;
  wait_cycles(300);
  expect_equal("steps applied while the unit owns the bus", steps_applied, 0);
  owner = 1'b0;
  wait_cycles(300);
  votes_on = 1'b0;
  if (steps_applied == 0) fail("no step once the controller owns the bus");
  drain("vote owner");
endtask

task automatic test_mc_reset();
  // votes pending and a rank asleep when the controller is reset in mid-round
  u_cfg_if.cfg.osc_en         = 1'b1;
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gap_timeout    = GAP_TIMEOUT_W'(30);
  mc_command(0, CMD_SRE, 2'b01);
  busy_hold = 100000;
  votes_on  = 1'b1;
  wait_cycles(40);
  votes_on = 1'b0;
  still_dies();
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) die_count[c][r][l] = 950;
  round_start(awake_ranks(), 1'b0);
  round_reads(awake_ranks(), 1'b0);
  mc_rst_n = 1'b0;
  wait_cycles(2);
  if (u_trk_if.sr != '0) fail("ranks asleep in controller reset");
  if (u_trk_if.rd_req || u_trk_if.osc_req) fail("request in controller reset");
  if (pending_steps() != 0) fail("reference steps left in reset");
  wait_cycles(3);
  mc_rst_n = 1'b1;
  u_trk_if.osc_abort = 1'b1;
  @(negedge clk);
  u_trk_if.osc_abort = 1'b0;
  wait_cycles(30);
  expect_equal("round writes after abort", got_round_writes, 0);
  if (u_trk_if.osc_done) fail("osc_done after abort");

  // a round the sequencer ends normally after a controller reset writes nothing
  busy_hold = 0;
  round_start(ALL_RANKS, 1'b0);
  round_reads(ALL_RANKS, 1'b0);
  mc_rst_n = 1'b0;
  @(negedge clk);
  mc_rst_n = 1'b1;
  round_finish(ALL_RANKS, 1'b0, 1'b1);
  expect_equal("round writes after reset", got_round_writes, 0);

  // a round that starts in the first cycle after the reset
  mc_rst_n = 1'b0;
  wait_cycles(2);
  mc_rst_n = 1'b1;
  run_round(ALL_RANKS, 1'b0);
  expect_equal("round writes", got_round_writes, 8);
  drain("controller reset");
endtask

task automatic test_unit_reset();
  still_dies();
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) die_count[c][r][l] = 960;
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  votes_on  = 1'b1;
  busy_hold = 100000;

  // writes held by the store when the reset comes
  ready_pct = 0;
  round_start(ALL_RANKS, 1'b0);
  round_reads(ALL_RANKS, 1'b0);
  u_trk_if.osc_end = 1'b1;
  @(negedge clk);
  u_trk_if.osc_end = 1'b0;
  wait_cycles(6);
  if (!u_code_if.valid) fail("no round write waiting");
  rst_n = 1'b0;
  wait_cycles(3);
  exp_count_stat = '0;
  ready_pct = 100;
  busy_hold = 0;
  rst_n = 1'b1;

  // a round and votes in the first cycle after the reset
  round_start(ALL_RANKS, 1'b0);
  if (got_round_writes != 0) fail("round write after the unit reset");
  round_reads(ALL_RANKS, 1'b0);
  round_finish(ALL_RANKS, 1'b0, 1'b0);
  expect_equal("round writes", got_round_writes, 8);
  drain("unit reset");
endtask

task automatic test_interval();
  u_cfg_if.cfg.sp[0].osc_interval = INTERVAL_W'(2);
  u_cfg_if.cfg.sp[1].osc_interval = INTERVAL_W'(1);
  u_cfg_if.cfg.sp[2].osc_interval = '0;
  expect_no_osc_req(600, "tracking off");
  u_cfg_if.cfg.osc_en = 1'b1;
  expect_osc_req(511, 515, "enable");
  wait_cycles(50);
  if (!u_trk_if.osc_req) fail("osc_req dropped before go");
  take_osc_req();
  expect_osc_req(508, 516, "after a round");
  take_osc_req();

  // a switch restarts the interval
  wait_cycles(300);
  u_trk_if.switched = 1'b1;
  @(negedge clk);
  u_trk_if.switched = 1'b0;
  expect_osc_req(508, 516, "after a switch");
  take_osc_req();

  active_sp = SP_W'(1);
  u_trk_if.switched = 1'b1;
  @(negedge clk);
  u_trk_if.switched = 1'b0;
  expect_osc_req(252, 260, "set point 1");
  take_osc_req();

  // a controller reset restarts it
  wait_cycles(200);
  mc_rst_n = 1'b0;
  wait_cycles(2);
  mc_rst_n = 1'b1;
  expect_osc_req(252, 260, "after a controller reset");
  take_osc_req();

  active_sp = SP_W'(2);
  u_trk_if.switched = 1'b1;
  @(negedge clk);
  u_trk_if.switched = 1'b0;
  expect_no_osc_req(2000, "interval zero");
  check_results("interval");
endtask

task automatic test_requests();
  // nothing is requested with oscillator tracking off
  u_cfg_if.cfg.trk_after_switch = 1'b1;
  u_cfg_if.osc_now  = 1'b1;
  u_trk_if.switched = 1'b1;
  @(negedge clk);
  u_cfg_if.osc_now  = 1'b0;
  u_trk_if.switched = 1'b0;
  mc_command(0, CMD_SRE, 2'b01);
  mc_command(0, CMD_SRX, 2'b01);
  expect_no_osc_req(50, "tracking off");

  u_cfg_if.cfg.osc_en = 1'b1;
  u_cfg_if.osc_now = 1'b1;
  @(negedge clk);
  u_cfg_if.osc_now = 1'b0;
  expect_osc_req(0, 2, "osc_now");
  wait_cycles(100);
  if (!u_trk_if.osc_req) fail("osc_req dropped before go");
  take_osc_req();
  expect_no_osc_req(50, "after the round");

  // a pending request goes when tracking is turned off
  u_cfg_if.osc_now = 1'b1;
  @(negedge clk);
  u_cfg_if.osc_now = 1'b0;
  expect_osc_req(0, 2, "osc_now again");
  u_cfg_if.cfg.osc_en = 1'b0;
  wait_cycles(2);
  if (u_trk_if.osc_req) fail("osc_req with tracking off");
  u_cfg_if.cfg.osc_en = 1'b1;

  u_cfg_if.cfg.trk_after_switch = 1'b0;
  u_trk_if.switched = 1'b1;
  @(negedge clk);
  u_trk_if.switched = 1'b0;
  expect_no_osc_req(50, "switch without tracking after it");

  u_cfg_if.cfg.trk_after_switch = 1'b1;
  u_trk_if.switched = 1'b1;
  @(negedge clk);
  u_trk_if.switched = 1'b0;
  expect_osc_req(0, 2, "switch");
  take_osc_req();

  // requests at go and during a round are merged into it
  u_trk_if.osc_go  = 1'b1;
  u_cfg_if.osc_now = 1'b1;
  @(negedge clk);
  u_trk_if.osc_go  = 1'b0;
  u_cfg_if.osc_now = 1'b0;
  wait_cycles(3);
  mc_command(1, CMD_SRE, 2'b10);
  mc_command(1, CMD_SRX, 2'b10);
  u_cfg_if.osc_now = 1'b1;
  @(negedge clk);
  u_cfg_if.osc_now = 1'b0;
  u_trk_if.osc_end = 1'b1;
  @(negedge clk);
  u_trk_if.osc_end = 1'b0;
  while (!u_trk_if.osc_done) @(negedge clk);
  exp_rounds++;
  expect_no_osc_req(20, "merged requests");
  check_results("requests");
endtask

// the sequencer's part in random order, with traffic and votes running
task automatic test_random();
  int cycles;
  int rounds;
  int windows;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
  u_cfg_if.cfg.osc_en          = 1'b1;
  u_cfg_if.cfg.rd_en           = 1'b1;
  u_cfg_if.cfg.gate_en         = 1'b1;
  u_cfg_if.cfg.byte_mode       = 1'($urandom_range(1));
  u_cfg_if.cfg.vote_threshold  = VOTE_W'($urandom_range(1, 6));
  u_cfg_if.cfg.gate_threshold  = VOTE_W'($urandom_range(1, 6));
  u_cfg_if.cfg.gap_timeout     = GAP_TIMEOUT_W'($urandom_range(20, 200));
  u_cfg_if.cfg.sp[0].osc_interval = INTERVAL_W'($urandom_range(1, 4));
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        store_q[c][r].osc_applied[l] = APPLIED_W'($urandom_range(0, 100) - 50);
        ref_q[c][r].osc_applied[l]   = store_q[c][r].osc_applied[l];
      end
    end
  end
  traffic_on = 1'b1;
  votes_on   = 1'b1;
  read_pct   = $urandom_range(10, 60);
  ready_pct  = $urandom_range(30, 100);
  rounds     = 0;
  windows    = 0;
  while (cycle < cycles) begin
    if (u_trk_if.osc_req && $urandom_range(3) == 0) begin
      u_cfg_if.cfg.osc_limit     = DELTA_W'($urandom_range(0, 600));
      u_cfg_if.cfg.osc_threshold = DELTA_W'($urandom_range(0, 12));
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int l = 0; l < LANES; l++) begin
            case ($urandom_range(9))
              0: die_count[c][r][l] = 0;
              1: die_count[c][r][l] = 16'hffff;
              default: begin
                die_count[c][r][l] = int'(ref_q[c][r].base[l]) + int'($urandom_range(0, 120)) - 60;
                if (die_count[c][r][l] < 0) die_count[c][r][l] = 0;
                if (die_count[c][r][l] > 65535) die_count[c][r][l] = 65535;
              end
            endcase
            if ($urandom_range(9) == 0) begin
              store_q[c][r].k[l] = '0;
              ref_q[c][r].k[l]   = '0;
            end
          end
        end
      end
      run_round(awake_ranks(), $urandom_range(19) == 0);
      check_codes("random round");
      rounds++;
    end else if (u_trk_if.rd_req && $urandom_range(3) == 0) begin
      run_window();
      windows++;
    end else begin
      case ($urandom_range(199))
        0: mc_command($urandom_range(NUM_CH - 1), CMD_SRE, NUM_RANKS'($urandom_range(1, 3)));
        1: mc_command($urandom_range(NUM_CH - 1), CMD_SRX, NUM_RANKS'($urandom_range(1, 3)));
        2: busy_hold = $urandom_range(50, 400);
        3: read_pct = $urandom_range(5, 80);
        4: late_pct = $urandom_range(20, 80);
        5: begin
          u_cfg_if.osc_now = 1'b1;
          @(negedge clk);
          u_cfg_if.osc_now = 1'b0;
        end
        6: u_cfg_if.cfg.vote_threshold = VOTE_W'($urandom_range(0, 6));
        7: u_cfg_if.cfg.gate_en = !u_cfg_if.cfg.gate_en;
        10: if ($urandom_range(4) == 0) active_sp = SP_W'($urandom_range(0, NUM_SP - 1));
        9: if ($urandom_range(4) == 0) begin
          u_cfg_if.cfg.osc_en = 1'b0;
          wait_cycles($urandom_range(1, 40));
          u_cfg_if.cfg.osc_en = 1'b1;
        end
        8: if ($urandom_range(9) == 0) begin
          mc_rst_n = 1'b0;
          wait_cycles($urandom_range(1, 4));
          mc_rst_n = 1'b1;
        end
        default: @(negedge clk);
      endcase
    end
  end
  drain("random");
  $display("random: %0d rounds, %0d windows, %0d steps applied", rounds, windows, steps_applied);
  if (rounds < 5 || steps_applied < 50) fail("too little activity");
endtask

task automatic run_test(input string name);
  start();
  case (name)
    "trk_osc_count":    test_osc_count();
    "trk_osc_limit":    test_osc_limit();
    "trk_osc_below":    test_osc_below();
    "trk_osc_k_zero":   test_osc_k_zero();
    "trk_osc_x16":      test_osc_x16();
    "trk_osc_byte":     test_osc_byte();
    "trk_osc_two_dies": test_osc_two_dies();
    "trk_osc_base":     test_osc_base();
    "trk_osc_clamp":    test_osc_clamp();
    "trk_osc_abort":    test_osc_abort();
    "trk_osc_steady":   test_osc_steady();
    "trk_sr_round":     test_sr_round();
    "trk_sr_skip":      test_sr_skip();
    "trk_votes":        test_votes();
    "trk_vote_saturate": test_vote_saturate();
    "trk_sp_change":    test_sp_change();
    "trk_step_gap":     test_step_gap();
    "trk_step_window":  test_step_window();
    "trk_step_cut":     test_step_cut();
    "trk_step_withdraw": test_step_withdraw();
    "trk_vote_owner":   test_vote_owner();
    "trk_mc_reset":     test_mc_reset();
    "trk_unit_reset":   test_unit_reset();
    "trk_interval":     test_interval();
    "trk_requests":     test_requests();
    "trk_random":       test_random();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
