// directed and random tests, picked by +TEST

localparam logic [NUM_CH-1:0][NUM_RANKS-1:0] ALL_RANKS = '1;

function automatic void expect_equal(input string what, input int got, input int expected);
  if (got != expected) fail($sformatf("%s: %0d, expected %0d", what, got, expected));
endfunction

task automatic all_counts(input int count);
  foreach (die_count[c, r, l]) die_count[c][r][l] = count;
endtask

// a base round that sets D and d0 of every die from its count
task automatic base_all(input int count);
  all_counts(count);
  run_round(ALL_RANKS, 1'b1);
  check_results("base round");
endtask

task automatic set_wr_dq(input int c, input int r, input int l, input int code);
  for (int b = 0; b < LANE_BITS; b++) begin
    store_q[c][r].wr_dq[l][b] = CODE_W'(code + b % 2);
    ref_q[c][r].wr_dq[l][b]   = CODE_W'(code + b % 2);
  end
endtask

task automatic set_d0(input int c, input int r, input int l, input int d0);
  store_q[c][r].d0[l] = PS_W'(d0);
  ref_q[c][r].d0[l]   = PS_W'(d0);
endtask

task automatic test_osc_count();
  all_counts(1000);
  die_count[0][0][0] = 0;
  die_count[0][1][1] = 16'hffff;
  run_round(ALL_RANKS, 1'b0);
  check_results("bad counts");
  expect_equal("count errors", got_err_count, 2);
  expect_equal("unmeasured delay", int'(u_drift_if.d[0][0][0]), 0);
  expect_equal("measured delay", int'(u_drift_if.d[1][0][0]), 7680);

  // the discarded dies take their first good count
  die_count[0][0][0] = 990;
  die_count[0][1][1] = 1010;
  run_round(ALL_RANKS, 1'b0);
  check_results("good counts");
  expect_equal("first delay", int'(u_drift_if.d[0][0][0]), 7757);
endtask

task automatic test_osc_limit();
  base_all(1000);
  die_count[0][0][0] = 950;
  die_count[0][0][1] = 1040;
  die_count[1][1][0] = 959;
  die_count[1][1][1] = 958;
  run_round(ALL_RANKS, 1'b0);
  check_results("limit");
  expect_equal("limit errors", got_err_limit, 3);
  expect_equal("held delay", int'(u_drift_if.d[0][0][0]), 7680);
  expect_equal("taken delay", int'(u_drift_if.d[0][0][1]), 7384);
endtask

task automatic test_osc_below();
  u_cfg_if.cfg.osc_limit     = DELTA_W'(200);
  u_cfg_if.cfg.osc_threshold = DELTA_W'(8);
  base_all(1000);
  die_count[0][0][0] = 950;
  die_count[0][0][1] = 940;
  die_count[0][1][0] = 1060;
  die_count[0][1][1] = 1080;
  run_round(ALL_RANKS, 1'b0);
  drain("threshold 8");
  expect_equal("offsets applied", offsets_applied, 2);

  // with a threshold of 1 the small ones follow
  u_cfg_if.cfg.osc_threshold = DELTA_W'(1);
  die_count[0][0][0] = 951;
  die_count[0][1][0] = 1061;
  run_round(ALL_RANKS, 1'b0);
  drain("threshold 1");
  expect_equal("offsets applied", offsets_applied, 4);

  // a threshold of 0 acts as 1
  u_cfg_if.cfg.osc_threshold = '0;
  die_count[0][0][0] = 960;
  run_round(ALL_RANKS, 1'b0);
  drain("threshold 0");
  expect_equal("offsets applied", offsets_applied, 5);
endtask

// a die whose d0 is 0 is not tracked: its delay follows, its offset stays 0
task automatic test_osc_d0_zero();
  all_counts(1000);
  run_round(ALL_RANKS, 1'b0);
  all_counts(960);
  run_round(ALL_RANKS, 1'b0);
  drain("d0 zero");
  expect_equal("offsets applied", offsets_applied, 0);
  expect_equal("delay", int'(u_drift_if.d[1][1][1]), 8000);

  // a write-eye result of one lane gives it a reference, and the next change moves it alone
  set_d0(1, 1, 1, 7680);
  die_count[1][1][1] = 950;
  run_round(ALL_RANKS, 1'b0);
  drain("one lane trained");
  expect_equal("offsets applied", offsets_applied, 1);
  if (offs_q[1][1].wr_dq[1] == '0) fail("no offset on the trained lane");
endtask

task automatic test_osc_x16();
  u_cfg_if.cfg.byte_mode = 1'b0;
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      die_count[c][r][0] = 1000 + 10 * r;
      die_count[c][r][1] = 5;
    end
  end
  run_round(ALL_RANKS, 1'b1);
  check_results("x16 base");
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      die_count[c][r][0] = 980 - 10 * c;
      expect_equal("lanes of one die", int'(u_drift_if.d[c][r][1]), int'(u_drift_if.d[c][r][0]));
    end
  end
  run_round(ALL_RANKS, 1'b0);
  drain("x16");
  expect_equal("offsets applied", offsets_applied, 8);
endtask

task automatic test_osc_byte();
  base_all(3000);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      die_count[c][r][0] = 3000 - 60 - c - r;
      die_count[c][r][1] = 3000 + 70 + c + r;
    end
  end
  run_round(ALL_RANKS, 1'b0);
  drain("byte mode");
  expect_equal("offsets applied", offsets_applied, 8);
endtask

// two dies trained at different delays drift by the same picoseconds and each moves by its own scale
task automatic test_osc_two_dies();
  all_counts(1000);
  die_count[0][1][0] = 2000;
  die_count[0][1][1] = 500;
  run_round(ALL_RANKS, 1'b1);
  check_results("two bases");
  die_count[0][1][0] = 1975;
  die_count[0][1][1] = 495;
  run_round(ALL_RANKS, 1'b0);
  drain("two dies");
  expect_equal("die 0 offset", off_of(offs_q[0][1].wr_dq[0]), offset_of(3889, 3840, 1119, 1'b0));
  expect_equal("die 1 offset", off_of(offs_q[0][1].wr_dq[1]), offset_of(15515, 15360, 1119, 1'b0));
endtask

task automatic test_osc_base();
  all_counts(1500);
  die_count[0][1][0] = 0;
  die_count[1][0][1] = 16'hffff;
  run_round(ALL_RANKS, 1'b1);
  check_results("bad base counts");
  expect_equal("base writes", got_round_writes, 6);
  expect_equal("count errors", got_err_count, 2);
  expect_equal("kept d0", int'(store_q[0][1].d0[0]), 0);

  // a base round far from the present delay is taken, and clears the write offset
  die_count[0][1][0] = 1500;
  die_count[1][0][1] = 1540;
  run_round(ALL_RANKS, 1'b0);
  all_counts(1480);
  run_round(ALL_RANKS, 1'b0);
  drain("drift before base");
  all_counts(700);
  run_round(ALL_RANKS, 1'b1);
  drain("base round");
  expect_equal("limit errors", got_err_limit, 0);
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) expect_equal("offset after base", off_of(offs_q[c][r].wr_dq[l]), 0);

  // the same counts against the new reference change nothing
  run_round(ALL_RANKS, 1'b0);
  drain("same counts");
  all_counts(694);
  run_round(ALL_RANKS, 1'b0);
  drain("drift after base");
endtask

task automatic test_osc_clamp();
  u_cfg_if.cfg.osc_limit = DELTA_W'(200);
  set_wr_dq(0, 0, 0, 250);
  set_wr_dq(1, 1, 1, 3);
  base_all(1000);
  die_count[0][0][0] = 950;
  die_count[1][1][1] = 1050;
  die_count[1][0][1] = 990;
  run_round(ALL_RANKS, 1'b0);
  drain("clamp");
  expect_equal("clamp errors", got_err_clamp, 2);
  expect_equal("clamped code", int'(tracked[0][0].wr_dq[0][1]), 255);
  expect_equal("clamped code", int'(tracked[1][1].wr_dq[1][0]), 0);

  // the offset keeps its value, so the code returns with the drift
  die_count[0][0][0] = 1000;
  die_count[1][1][1] = 1000;
  run_round(ALL_RANKS, 1'b0);
  drain("unclamped");
  expect_equal("returned code", int'(tracked[0][0].wr_dq[0][1]), 251);
endtask

// the sequencer aborts a round before its end: nothing is computed and no done follows
task automatic test_osc_abort();
  base_all(1000);
  all_counts(970);
  round_start(ALL_RANKS, 1'b0);
  round_reads(ALL_RANKS, 1'b0);
  u_trk_if.osc_abort = 1'b1;
  @(negedge clk);
  u_trk_if.osc_abort = 1'b0;
  for (int i = 0; i < 300; i++) begin
    if (u_trk_if.osc_done) fail("osc_done after abort");
    @(negedge clk);
  end
  drain("after abort");
  expect_equal("delay after abort", int'(u_drift_if.d[0][0][0]), 7680);

  // the next round runs in full
  run_round(ALL_RANKS, 1'b0);
  drain("round after abort");
endtask

// a drift that holds still moves the offsets once, and each later round moves them only on a change
task automatic test_osc_steady();
  u_cfg_if.cfg.osc_limit = DELTA_W'(100);
  base_all(1000);
  die_count[0][0][0] = 970;
  die_count[0][0][1] = 960;
  for (int round = 0; round < 4; round++) begin
    run_round(ALL_RANKS, 1'b0);
    drain($sformatf("steady drift, round %0d", round));
  end
  expect_equal("offsets applied", offsets_applied, 2);
  expect_equal("lane 0 offset", off_of(offs_q[0][0].wr_dq[0]), 4);

  die_count[0][0][0] = 960;
  run_round(ALL_RANKS, 1'b0);
  drain("more drift");
  expect_equal("lane 0 offset", off_of(offs_q[0][0].wr_dq[0]), 5);

  // a change under the threshold is not applied
  u_cfg_if.cfg.osc_threshold = DELTA_W'(4);
  die_count[0][0][0] = 955;
  run_round(ALL_RANKS, 1'b0);
  drain("under the threshold");
  expect_equal("lane 0 offset", off_of(offs_q[0][0].wr_dq[0]), 5);

  // the drift goes away and both lanes return to their trained codes
  u_cfg_if.cfg.osc_threshold = DELTA_W'(1);
  all_counts(1000);
  run_round(ALL_RANKS, 1'b0);
  drain("drift gone");
  expect_equal("lane 0 offset", off_of(offs_q[0][0].wr_dq[0]), 0);
  expect_equal("lane 1 offset", off_of(offs_q[0][0].wr_dq[1]), 0);
endtask

// the divider against the bench's quotient over many counts and run times
task automatic test_div();
  int edges [8] = '{1, 2, 3, 117, 118, 65533, 65534, 256};
  u_cfg_if.cfg.osc_limit = '1;
  for (int round = 0; round < 48; round++) begin
    u_cfg_if.cfg.sp[0].osc_ps = RUN_PS_W'(round % 4 == 0 ? $urandom_range(1, (1 << RUN_PS_W) - 1) : 960000);
    foreach (die_count[c, r, l]) begin
      die_count[c][r][l] = round < 4 ? edges[(c * 4 + r * 2 + l + round) % 8] : $urandom_range(1, 65534);
    end
    run_round(ALL_RANKS, round % 8 == 0);
    drain($sformatf("divider round %0d", round));
  end
endtask

// a step beyond the limit is held and confirmed by a round requested at once, a single bad count is
// filtered
task automatic test_osc_confirm();
  u_cfg_if.cfg.osc_en = 1'b1;
  base_all(1000);
  die_count[0][1][0] = 900;
  run_round(ALL_RANKS, 1'b0);
  check_results("candidate");
  expect_equal("limit errors", got_err_limit, 1);
  expect_equal("held delay", int'(u_drift_if.d[0][1][0]), 7680);
  expect_osc_req(0, 3, "confirming round");
  run_round(ALL_RANKS, 1'b0);
  drain("confirmed");
  expect_equal("confirmed delay", int'(u_drift_if.d[0][1][0]), 8533);
  expect_no_osc_req(40, "after the confirmation");

  // a single bad count makes a candidate that the next round drops
  die_count[0][1][0] = 800;
  run_round(ALL_RANKS, 1'b0);
  expect_osc_req(0, 3, "bad count");
  die_count[0][1][0] = 901;
  run_round(ALL_RANKS, 1'b0);
  drain("filtered");
  expect_equal("filtered delay", int'(u_drift_if.d[0][1][0]), 8523);
  expect_no_osc_req(40, "after the filtered count");
  die_count[0][1][0] = 800;
  run_round(ALL_RANKS, 1'b0);
  drain("new candidate");
  expect_equal("limit errors", got_err_limit, 3);
  expect_equal("held delay", int'(u_drift_if.d[0][1][0]), 8523);

  // a confirming request waits while tracking is off, and goes with it
  u_cfg_if.cfg.osc_en = 1'b0;
  wait_cycles(3);
  if (u_trk_if.osc_req) fail("osc_req with tracking off");
endtask

// the first measurement after a fill is taken whatever its distance
task automatic test_osc_first();
  for (int c = 0; c < NUM_CH; c++)
    for (int r = 0; r < NUM_RANKS; r++)
      for (int l = 0; l < LANES; l++) die_count[c][r][l] = 300 + 500 * (c * 4 + r * 2 + l);
  run_round(ALL_RANKS, 1'b0);
  check_results("first after power-up fill");
  expect_equal("limit errors", got_err_limit, 0);
  expect_equal("first delay", int'(u_drift_if.d[1][1][1]), 7680000 / 3800);

  // after the first, a far count is a candidate
  all_counts(1000);
  run_round(ALL_RANKS, 1'b0);
  check_results("second measurement");
  expect_equal("limit errors", got_err_limit, 8);

  // a base round is taken, and so is the first round after a new fill
  run_round(ALL_RANKS, 1'b1);
  all_counts(1100);
  fill();
  run_round(ALL_RANKS, 1'b0);
  drain("first after a fill");
  expect_equal("limit errors", got_err_limit, 8);
  expect_equal("delay after fill", int'(u_drift_if.d[0][0][0]), 6981);
endtask

// write offsets wait for a gap in the writes of their channel, and read bursts do not hold them
task automatic test_wr_gap();
  int applied;
  base_all(1000);
  all_counts(970);
  wr_hold   = 100000;
  busy_hold = 0;
  run_round(ALL_RANKS, 1'b0);
  wait_cycles(50);
  expect_equal("offsets applied with no write gap", offsets_applied, 0);
  if (pending_offsets() != 8) fail($sformatf("%0d write offsets pending, expected 8", pending_offsets()));
  if (u_trk_if.rd_req) fail("read request with no gap timeout");

  // reads everywhere and no writes
  busy_hold = 300;
  wr_hold   = 0;
  wait_cycles(40);
  expect_equal("offsets applied in write gaps", offsets_applied, 8);
  busy_hold = 0;
  drain("write gaps");

  // mixed traffic
  all_counts(990);
  traffic_on = 1'b1;
  read_pct   = 30;
  write_pct  = 40;
  run_round(ALL_RANKS, 1'b0);
  wait_cycles(400);
  drain("mixed traffic");
  expect_equal("offsets applied", offsets_applied, 16);
endtask

// offsets that find no gap within the gap time ask for a step window, which applies them all
task automatic test_wr_window();
  int waited;
  u_cfg_if.cfg.gap_timeout = GAP_TIMEOUT_W'(40);
  base_all(1000);
  all_counts(960);
  wr_hold = 100000;
  run_round(ALL_RANKS, 1'b0);
  waited = 0;
  while (!u_trk_if.rd_req && waited < 100) begin
    @(negedge clk);
    waited++;
  end
  if (!u_trk_if.rd_req) fail("no rd_req for overdue write offsets");
  expect_equal("offsets applied before the window", offsets_applied, 0);
  run_window();
  if (pending_offsets() != 0) fail("write offsets left after the window");
  expect_equal("offsets applied in the window", offsets_applied, 8);
  wait_cycles(2);
  if (u_trk_if.rd_req) fail("rd_req after the window");
  drain("write window");
endtask

// a frequency change drops pending work, holds the arithmetic, and leaves the drift state alone
task automatic test_fc_busy();
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] delay;
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(2);
  base_all(1000);

  // steps and write offsets pending with no gaps
  all_counts(960);
  wr_hold   = 100000;
  busy_hold = 100000;
  votes_on  = 1'b1;
  run_round(ALL_RANKS, 1'b0);
  wait_cycles(30);
  if (pending_steps() == 0 || pending_offsets() == 0) fail("nothing pending before the change");
  u_trk_if.fc_busy = 1'b1;
  wait_cycles(2);
  if (pending_steps() != 0 || pending_offsets() != 0) fail("reference left items pending");
  busy_hold = 0;
  wr_hold   = 0;
  wait_cycles(200);
  expect_equal("offsets applied during the change", offsets_applied, 0);
  if (u_dut.u_vote.pending != '0) fail("items pending during the change");
  if (u_dut.u_vote.vote_q != '0) fail("votes counted during the change");
  votes_on = 1'b0;
  u_trk_if.fc_busy = 1'b0;
  wait_cycles(4);
  drain("change dropped the pending work");

  // a round's arithmetic waits for the end of the change
  all_counts(940);
  round_start(ALL_RANKS, 1'b0);
  round_reads(ALL_RANKS, 1'b0);
  fork
    round_finish(ALL_RANKS, 1'b0, 1'b0);
    begin
      u_trk_if.fc_busy = 1'b1;
      delay = u_drift_if.d;
      for (int i = 0; i < 300; i++) begin
        @(negedge clk);
        if (u_drift_if.d != delay) fail("delay changed during a frequency change");
        if (u_trk_if.osc_done) fail("round done during a frequency change");
      end
      u_trk_if.fc_busy = 1'b0;
    end
  join
  drain("round held by the change");
  if (u_drift_if.d[0][0][0] == delay[0][0][0]) fail("round did not resume");
endtask

// A round's arithmetic that meets a frequency change divides by the run time of the set point it ran at.
// Set point 0 runs 533 cycles of 1875 ps and set point 1 has the default 960000 ps, with no drift.
task automatic test_osc_fc_sp();
  u_cfg_if.cfg.byte_mode    = 1'b0;
  u_cfg_if.cfg.osc_limit    = DELTA_W'(40);
  u_cfg_if.cfg.sp[0].osc_ps = RUN_PS_W'(999375);
  u_cfg_if.cfg.sp[1].osc_ps = RUN_PS_W'(960000);
  active_sp = SP_W'(1);
  wait_cycles(2);
  base_all(1708);
  expect_equal("delay at set point 1", int'(u_drift_if.d[0][0][0]), 4496);

  // changes to set point 0 and back, 0 to 7 cycles after the round's end, the last one withdrawn
  for (int delay = 0; delay < 9; delay++) begin
    round_start(ALL_RANKS, 1'b0);
    round_reads(ALL_RANKS, 1'b0);
    fork
      round_finish(ALL_RANKS, 1'b0, 1'b0);
      begin
        wait_cycles(1 + (delay % 8));
        u_trk_if.fc_busy = 1'b1;
        wait_cycles(20);
        if (delay < 8) active_sp = SP_W'(0);
        wait_cycles(20);
        u_trk_if.fc_busy = 1'b0;
      end
    join
    drain($sformatf("change %0d cycles after the round", delay % 8));
    expect_equal("delay after the change", int'(u_drift_if.d[1][1][1]), 4496);
    u_trk_if.fc_busy = 1'b1;
    wait_cycles(4);
    active_sp = SP_W'(1);
    wait_cycles(4);
    u_trk_if.fc_busy = 1'b0;
    wait_cycles(4);
  end
  expect_equal("offsets applied", offsets_applied, 0);
endtask

// a step of a code at its clamp is refused by the store, raises CLAMP, and moves no drift sum
task automatic test_step_clamp();
  for (int r = 0; r < NUM_RANKS; r++) begin
    for (int l = 0; l < LANES; l++) begin
      store_q[0][r].rd_dqs[l] = CODE_W'(CODE_MAX);
      ref_q[0][r].rd_dqs[l]   = CODE_W'(CODE_MAX);
      store_q[1][r].gate[l]   = '0;
      ref_q[1][r].gate[l]     = '0;
    end
  end
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(2);
  late_pct  = 100;
  ready_pct = 100;
  votes_on  = 1'b1;
  wait_cycles(300);
  votes_on = 1'b0;
  drain("clamped read steps");
  if (got_err_clamp == 0) fail("no clamped step");
  for (int r = 0; r < NUM_RANKS; r++) begin
    for (int l = 0; l < LANES; l++) begin
      expect_equal("read sum at the clamp", int'($signed(u_drift_if.e_rd[0][r][l])), 0);
      expect_equal("read offset at the clamp", off_of(offs_q[0][r].rd_dqs[l]), 0);
    end
  end
  if (steps_applied == got_err_clamp) fail("no step applied away from the clamp");
endtask

// drift sums follow every move at the code step of the active set point, and saturate
task automatic test_moves();
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(2);
  traffic_on   = 1'b1;
  votes_on     = 1'b1;
  recenter_pct = 20;
  wait_cycles(1500);
  active_sp = SP_W'(2);
  wait_cycles(1500);
  drain("moves");
  if (steps_applied < 20) fail($sformatf("only %0d steps applied", steps_applied));

  // moves of one lane in consecutive cycles, each added to the sum the last one left
  traffic_on   = 1'b0;
  votes_on     = 1'b0;
  wait_cycles(20);
  inject_burst = 12;
  wait_cycles(30);
  drain("back-to-back moves");

  // a large code step runs the sums into their limits
  u_cfg_if.cfg.sp[2].code_ps = PS_W'(16'h7000);
  traffic_on   = 1'b1;
  votes_on     = 1'b1;
  late_pct     = 90;
  recenter_pct = 40;
  wait_cycles(2000);
  late_pct = 10;
  wait_cycles(2000);
  drain("saturated sums");
endtask

// the rank state follows the commands through a reset of the unit, and an exit in it asks for a round
task automatic test_rank_reset();
  u_cfg_if.cfg.osc_en = 1'b1;
  mc_command(0, CMD_SRE, 2'b01);
  rst_n = 1'b0;
  wait_cycles(2);
  if (u_trk_if.sr != 4'b0001) fail($sformatf("rank state %b in the unit's reset", u_trk_if.sr));
  mc_command(1, CMD_SRE, 2'b10);
  mc_command(0, CMD_SRX, 2'b01);
  mc_command(0, CMD_SRE, 2'b10);
  wait_cycles(2);
  rst_n = 1'b1;
  if (u_trk_if.sr != 4'b1010) fail($sformatf("rank state %b after the unit's reset", u_trk_if.sr));
  expect_osc_req(0, 3, "exit during the reset");
  take_osc_req();
  expect_no_osc_req(30, "after the round");

  // with no exit during the reset, no round is asked for
  rst_n = 1'b0;
  mc_command(1, CMD_SRE, 2'b01);
  wait_cycles(2);
  rst_n = 1'b1;
  expect_no_osc_req(30, "no exit during the reset");
  if (u_trk_if.sr != 4'b1110) fail($sformatf("rank state %b", u_trk_if.sr));

  // the controller's reset wakes every rank
  mc_rst_n = 1'b0;
  wait_cycles(2);
  if (u_trk_if.sr != '0) fail("ranks asleep in controller reset");
  mc_rst_n = 1'b1;
  wait_cycles(4);
  check_results("rank reset");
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
  run_round(awake_ranks(), 1'b0);
  drain("after exit");
  expect_equal("measured delay", int'(u_drift_if.d[0][1][0]), 7680);
  expect_equal("asleep delay", int'(u_drift_if.d[1][1][0]), 0);

  // without oscillator tracking an exit requests nothing
  u_cfg_if.cfg.osc_en = 1'b0;
  mc_command(1, CMD_SRX, 2'b01);
  expect_no_osc_req(20, "exit with tracking off");
  if (u_trk_if.sr != 4'b1000) fail($sformatf("rank state %b", u_trk_if.sr));
endtask

task automatic test_sr_skip();
  base_all(1000);
  mc_command(1, CMD_SRE, 2'b10);
  wait_cycles(2);
  all_counts(960);
  round_start(awake_ranks(), 1'b0);
  round_reads(awake_ranks(), 1'b1);
  round_finish(4'b0111, 1'b0, 1'b0);
  drain("rank in self-refresh");
  expect_equal("offsets applied", offsets_applied, 6);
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
  wr_hold   = 400;
  while (busy_hold > 0 || u_mon_if.rd_inflight != '0) @(negedge clk);
  wait_cycles(4 * NUM_CH * NUM_RANKS * LANES * LOOPS);
  if (pending_steps() != 0) fail("steps still pending in a read gap with writes running");
  if (u_trk_if.rd_req) fail("read request with no gap timeout");
  drain("step gap");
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

// waits for the step window that an item held off the outputs asks for, and runs it
task automatic held_item_window(input string what);
  int waited;
  waited = 0;
  while (!u_trk_if.rd_req && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  if (!u_trk_if.rd_req) fail($sformatf("no step window for a %s held off the outputs", what));
  else run_window();
endtask

// A write offset taken in the last gap before unbroken writes reaches the outputs through a step window.
task automatic test_wr_held();
  int code;
  u_cfg_if.cfg.gap_timeout = GAP_TIMEOUT_W'(40);
  ready_pct = 100;
  base_all(1000);
  all_counts(1000);
  die_count[1][0][1] = 960;
  resume_writes = 1'b1;
  run_round(ALL_RANKS, 1'b0);
  expect_equal("offsets applied", offsets_applied, 1);
  if (wr_hold == 0) fail("writes did not resume");
  held_item_window("write offset");
  wait_cycles(2);
  for (int b = 0; b < LANE_BITS; b++) begin
    code = clamp_code(int'(ref_q[1][0].wr_dq[1][b]) + ref_off_wr[1][0][1]);
    expect_equal($sformatf("wr_dq code of bit %0d", b), int'(tracked[1][0].wr_dq[1][b]), code);
  end
  resume_writes = 1'b0;
  drain("write offset held");
endtask

// A write offset and a read step held off the outputs by unbroken bursts through a reset of the unit alone:
// the store keeps both, so they still reach the outputs through a step window after the reset.
task automatic test_reset_held();
  int waited;
  u_cfg_if.cfg.gap_timeout    = GAP_TIMEOUT_W'(40);
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  ready_pct = 100;
  base_all(1000);
  all_counts(1000);
  die_count[1][0][1] = 960;
  resume_writes = 1'b1;
  run_round(ALL_RANKS, 1'b0);
  expect_equal("offsets applied", offsets_applied, 1);
  if (wr_hold == 0) fail("writes did not resume");
  late_pct         = 100;
  vote_lanes       = '0;
  vote_lanes[0][1] = 1'b1;
  vote_rank_only   = 1;
  resume_reads     = 1'b1;
  votes_on         = 1'b1;
  waited = 0;
  while (steps_applied == 0 && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  votes_on = 1'b0;
  expect_equal("steps applied", steps_applied, 1);
  if (busy_hold == 0) fail("reads did not resume");
  wait_cycles(4);
  rst_n = 1'b0;
  exp_count_stat = '0;
  wait_cycles(8);
  rst_n = 1'b1;
  held_item_window("write offset and read step");
  wait_cycles(2);
  for (int b = 0; b < LANE_BITS; b++) begin
    expect_equal($sformatf("wr_dq code of bit %0d", b), int'(tracked[1][0].wr_dq[1][b]),
                 clamp_code(int'(ref_q[1][0].wr_dq[1][b]) + ref_off_wr[1][0][1]));
  end
  expect_equal("rd_dqs code", int'(tracked[0][1].rd_dqs[1]),
               clamp_code(int'(ref_q[0][1].rd_dqs[1]) + ref_off_rd[0][1][1]));
  resume_writes = 1'b0;
  resume_reads  = 1'b0;
  drain("items held through a reset");
endtask

// A read step taken in the last gap before unbroken reads reaches the outputs through a step window.
task automatic test_rd_held();
  int waited;
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gap_timeout    = GAP_TIMEOUT_W'(40);
  ready_pct      = 100;
  late_pct       = 100;
  vote_lanes     = '0;
  vote_lanes[0][1] = 1'b1;
  vote_rank_only = 1;
  resume_reads   = 1'b1;
  votes_on       = 1'b1;
  waited = 0;
  while (steps_applied == 0 && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  expect_equal("steps applied", steps_applied, 1);
  if (busy_hold == 0) fail("reads did not resume");
  held_item_window("read step");
  wait_cycles(2);
  expect_equal("rd_dqs code", int'(tracked[0][1].rd_dqs[1]),
               clamp_code(int'(ref_q[0][1].rd_dqs[1]) + ref_off_rd[0][1][1]));
  resume_reads = 1'b0;
  drain("read step held");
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

// a step window cut before its steps land: no done afterwards, and a new request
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
  // votes and write offsets pending and a rank asleep when the controller is reset in mid-round
  u_cfg_if.cfg.osc_en         = 1'b1;
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.gate_en        = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  u_cfg_if.cfg.gap_timeout    = GAP_TIMEOUT_W'(30);
  base_all(1000);
  all_counts(960);
  wr_hold = 100000;
  run_round(ALL_RANKS, 1'b0);
  mc_command(0, CMD_SRE, 2'b01);
  busy_hold = 100000;
  votes_on  = 1'b1;
  wait_cycles(20);
  votes_on = 1'b0;
  if (pending_offsets() == 0) fail("no write offset pending");
  all_counts(950);
  round_start(awake_ranks(), 1'b0, 1'b0);
  round_reads(awake_ranks(), 1'b0);
  mc_rst_n = 1'b0;
  wait_cycles(2);
  if (u_trk_if.sr != '0) fail("ranks asleep in controller reset");
  if (u_trk_if.rd_req || u_trk_if.osc_req) fail("request in controller reset");
  if (pending_steps() != 0 || pending_offsets() != 0) fail("reference items left in reset");
  wait_cycles(3);
  mc_rst_n = 1'b1;
  u_trk_if.osc_abort = 1'b1;
  @(negedge clk);
  u_trk_if.osc_abort = 1'b0;
  wait_cycles(30);
  if (u_trk_if.osc_done) fail("osc_done after abort");
  wr_hold   = 0;
  busy_hold = 0;

  // a round the sequencer ends normally after a controller reset computes nothing
  round_start(ALL_RANKS, 1'b0);
  round_reads(ALL_RANKS, 1'b0);
  mc_rst_n = 1'b0;
  @(negedge clk);
  mc_rst_n = 1'b1;
  round_finish(ALL_RANKS, 1'b0, 1'b1);
  drain("dropped round");

  // a round that starts in the first cycle after the reset
  mc_rst_n = 1'b0;
  wait_cycles(2);
  mc_rst_n = 1'b1;
  run_round(ALL_RANKS, 1'b0);
  drain("controller reset");
  expect_equal("delay", int'(u_drift_if.d[1][1][1]), 8084);
endtask

// the unit's reset drops control state and pending work and keeps the drift state
task automatic test_unit_reset();
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] delay;
  base_all(1000);
  all_counts(960);
  u_cfg_if.cfg.rd_en          = 1'b1;
  u_cfg_if.cfg.vote_threshold = VOTE_W'(2);
  recenter_pct = 20;
  votes_on     = 1'b1;
  wr_hold      = 100000;
  busy_hold    = 100000;
  run_round(ALL_RANKS, 1'b0);
  wait_cycles(40);
  if (pending_offsets() == 0) fail("no write offset pending");

  // a reset in the middle of a round's reads
  round_start(ALL_RANKS, 1'b0, 1'b0);
  round_reads(ALL_RANKS, 1'b0);
  recenter_pct = 0;
  wait_cycles(4);
  delay = u_drift_if.d;
  rst_n = 1'b0;
  wait_cycles(3);
  exp_count_stat = '0;
  wr_hold   = 0;
  busy_hold = 0;
  rst_n     = 1'b1;
  if (u_drift_if.d != delay) fail("delay lost in the unit's reset");

  // a round and votes in the first cycle after the reset
  all_counts(950);
  run_round(ALL_RANKS, 1'b0);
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

// the sequencer's part in random order, with traffic, votes, moves and frequency changes running
task automatic test_random();
  int cycles;
  int rounds;
  int windows;
  int changes;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
  u_cfg_if.cfg.osc_en          = 1'b1;
  u_cfg_if.cfg.rd_en           = 1'b1;
  u_cfg_if.cfg.gate_en         = 1'b1;
  u_cfg_if.cfg.byte_mode       = 1'($urandom_range(1));
  u_cfg_if.cfg.vote_threshold  = VOTE_W'($urandom_range(1, 6));
  u_cfg_if.cfg.gate_threshold  = VOTE_W'($urandom_range(1, 6));
  u_cfg_if.cfg.gap_timeout     = GAP_TIMEOUT_W'($urandom_range(20, 200));
  u_cfg_if.cfg.sp[0].osc_interval = INTERVAL_W'($urandom_range(1, 4));
  all_counts(1000);
  run_round(ALL_RANKS, 1'b1);
  traffic_on   = 1'b1;
  votes_on     = 1'b1;
  recenter_pct = $urandom_range(0, 5);
  read_pct     = $urandom_range(10, 50);
  write_pct    = $urandom_range(10, 40);
  ready_pct    = $urandom_range(30, 100);
  rounds       = 0;
  windows      = 0;
  changes      = 0;
  while (cycle < cycles) begin
    if (u_trk_if.osc_req && $urandom_range(3) == 0) begin
      u_cfg_if.cfg.osc_limit     = DELTA_W'($urandom_range(0, 40));
      u_cfg_if.cfg.osc_threshold = DELTA_W'($urandom_range(0, 3));
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int l = 0; l < LANES; l++) begin
            case ($urandom_range(19))
              0: die_count[c][r][l] = 0;
              1: die_count[c][r][l] = 16'hffff;
              2: die_count[c][r][l] = $urandom_range(600, 1400);
              default: die_count[c][r][l] = 1000 + int'($urandom_range(0, 80)) - 40;
            endcase
          end
        end
      end
      run_round(awake_ranks(), $urandom_range(19) == 0);
      rounds++;
    end else if (u_trk_if.rd_req && $urandom_range(3) == 0) begin
      run_window();
      windows++;
    end else begin
      case ($urandom_range(199))
        0: mc_command($urandom_range(NUM_CH - 1), CMD_SRE, NUM_RANKS'($urandom_range(1, 3)));
        1: mc_command($urandom_range(NUM_CH - 1), CMD_SRX, NUM_RANKS'($urandom_range(1, 3)));
        2: busy_hold = $urandom_range(50, 400);
        3: read_pct = $urandom_range(5, 60);
        4: late_pct = $urandom_range(20, 80);
        5: begin
          u_cfg_if.osc_now = 1'b1;
          @(negedge clk);
          u_cfg_if.osc_now = 1'b0;
        end
        6: u_cfg_if.cfg.vote_threshold = VOTE_W'($urandom_range(0, 6));
        7: u_cfg_if.cfg.gate_en = !u_cfg_if.cfg.gate_en;
        8: if ($urandom_range(9) == 0) begin
          mc_rst_n = 1'b0;
          wait_cycles($urandom_range(1, 4));
          mc_rst_n = 1'b1;
        end
        9: if ($urandom_range(4) == 0) begin
          u_cfg_if.cfg.osc_en = 1'b0;
          wait_cycles($urandom_range(1, 40));
          u_cfg_if.cfg.osc_en = 1'b1;
        end
        10: if ($urandom_range(2) == 0) begin
          u_trk_if.fc_busy = 1'b1;
          wait_cycles($urandom_range(5, 60));
          active_sp = SP_W'($urandom_range(0, NUM_SP - 1));
          wait_cycles($urandom_range(1, 60));
          u_trk_if.fc_busy  = 1'b0;
          u_trk_if.switched = 1'b1;
          @(negedge clk);
          u_trk_if.switched = 1'b0;
          changes++;
        end
        11: wr_hold = $urandom_range(20, 300);
        12: write_pct = $urandom_range(5, 60);
        default: @(negedge clk);
      endcase
    end
  end
  drain("random");
  $display("random: %0d rounds, %0d windows, %0d changes, %0d steps and %0d offsets applied", rounds, windows,
           changes, steps_applied, offsets_applied);
  if (rounds < 5 || steps_applied < 50) fail("too little activity");
endtask

task automatic run_test(input string name);
  start();
  case (name)
    "trk_osc_count":     test_osc_count();
    "trk_osc_limit":     test_osc_limit();
    "trk_osc_below":     test_osc_below();
    "trk_osc_d0_zero":   test_osc_d0_zero();
    "trk_osc_x16":       test_osc_x16();
    "trk_osc_byte":      test_osc_byte();
    "trk_osc_two_dies":  test_osc_two_dies();
    "trk_osc_base":      test_osc_base();
    "trk_osc_clamp":     test_osc_clamp();
    "trk_osc_abort":     test_osc_abort();
    "trk_osc_steady":    test_osc_steady();
    "trk_osc_confirm":   test_osc_confirm();
    "trk_osc_first":     test_osc_first();
    "trk_div":           test_div();
    "trk_wr_gap":        test_wr_gap();
    "trk_wr_window":     test_wr_window();
    "trk_wr_held":       test_wr_held();
    "trk_reset_held":    test_reset_held();
    "trk_fc_busy":       test_fc_busy();
    "trk_osc_fc_sp":     test_osc_fc_sp();
    "trk_step_clamp":    test_step_clamp();
    "trk_moves":         test_moves();
    "trk_rank_reset":    test_rank_reset();
    "trk_sr_round":      test_sr_round();
    "trk_sr_skip":       test_sr_skip();
    "trk_votes":         test_votes();
    "trk_vote_saturate": test_vote_saturate();
    "trk_sp_change":     test_sp_change();
    "trk_step_gap":      test_step_gap();
    "trk_step_window":   test_step_window();
    "trk_step_held":     test_rd_held();
    "trk_step_cut":      test_step_cut();
    "trk_step_withdraw": test_step_withdraw();
    "trk_vote_owner":    test_vote_owner();
    "trk_mc_reset":      test_mc_reset();
    "trk_unit_reset":    test_unit_reset();
    "trk_interval":      test_interval();
    "trk_requests":      test_requests();
    "trk_random":        test_random();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
