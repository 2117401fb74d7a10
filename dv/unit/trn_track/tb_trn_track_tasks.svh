// stimulus and checks shared by the tests

task automatic wait_cycles(input int count);
  repeat (count) @(negedge clk);
endtask

task automatic idle_inputs();
  u_trk_if.osc_go    = 1'b0;
  u_trk_if.osc_base  = 1'b0;
  u_trk_if.osc_ranks = '0;
  u_trk_if.osc_end   = 1'b0;
  u_trk_if.osc_abort = 1'b0;
  u_trk_if.rd_go     = 1'b0;
  u_trk_if.switched  = 1'b0;
  u_trk_if.fc_busy   = 1'b0;
  u_cfg_if.start     = 1'b0;
  u_cfg_if.abort     = 1'b0;
  u_cfg_if.fill      = 1'b0;
  u_cfg_if.recenter  = 1'b0;
  u_cfg_if.osc_now   = 1'b0;
  mrr_valid          = '0;
  mrr_rank           = '0;
  mrr_ma             = '0;
  mrr_data           = '0;
  u_mon_if.mc_cmd_valid = '0;
  for (int c = 0; c < NUM_CH; c++) u_mon_if.mc_cmd[c] = CMD_NOP;
  u_mon_if.mc_cs     = '0;
endtask

task automatic default_cfg();
  u_cfg_if.cfg                = '0;
  u_cfg_if.cfg.ranks          = '1;
  u_cfg_if.cfg.byte_mode      = 1'b1;
  u_cfg_if.cfg.osc_limit      = DELTA_W'(20);
  u_cfg_if.cfg.osc_threshold  = DELTA_W'(1);
  u_cfg_if.cfg.vote_threshold = VOTE_W'(4);
  u_cfg_if.cfg.gate_threshold = VOTE_W'(4);
  u_cfg_if.cfg.gap_timeout    = '0;
  for (int sp = 0; sp < NUM_SP; sp++) begin
    u_cfg_if.cfg.sp[sp].osc_ps     = RUN_PS_W'(960000);
    u_cfg_if.cfg.sp[sp].code_scale = SCALE_W'(1119 >> sp);
    u_cfg_if.cfg.sp[sp].code_ps    = PS_W'(59 << sp);
  end
endtask

// random trained codes, the same in the store and the reference, with no reference delay yet
task automatic random_codes();
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      store_q[c][r] = '0;
      offs_q[c][r]  = '0;
      for (int l = 0; l < LANES; l++) begin
        store_q[c][r].rd_dqs[l] = CODE_W'($urandom_range(16, 239));
        store_q[c][r].gate[l]   = CODE_W'($urandom_range(16, 239));
        for (int b = 0; b < LANE_BITS; b++) store_q[c][r].wr_dq[l][b] = CODE_W'($urandom_range(40, 215));
        die_count[c][r][l] = 1000;
      end
    end
  end
  ref_q = store_q;
endtask

task automatic clear_counts();
  got_err_count    = 0;
  got_err_limit    = 0;
  got_err_clamp    = 0;
  got_rounds       = 0;
  got_round_writes = 0;
  exp_err_count    = 0;
  exp_err_limit    = 0;
  exp_err_clamp    = 0;
  exp_rounds       = 0;
  exp_confirms     = 0;
  steps_applied    = 0;
  steps_raised     = 0;
  offsets_applied  = 0;
endtask

// both resets held, then released together, and a fill that clears the drift state
task automatic start();
  rst_n          = 1'b0;
  mc_rst_n       = 1'b0;
  traffic_on     = 1'b0;
  votes_on       = 1'b0;
  vote_lanes     = '1;
  vote_rank_only = -1;
  resume_reads   = 1'b0;
  resume_writes  = 1'b0;
  busy_hold      = 0;
  wr_hold        = 0;
  read_pct       = 20;
  write_pct      = 20;
  vote_pct       = 30;
  late_pct       = 70;
  recenter_pct   = 0;
  window_busy    = 1'b0;
  owner          = 1'b0;
  active_sp      = '0;
  ref_sr         = '0;
  exp_count_stat = '0;
  outcome_drop_ok = 1'b0;
  move_due_q     = 1'b0;
  foreach (inflight_left[c]) inflight_left[c] = 0;
  foreach (wr_left[c]) wr_left[c] = 0;
  foreach (exp_outcome[c, r, l]) begin
    exp_outcome[c][r][l] = OUT_NONE;
    exp_d0_due[c][r][l]  = 1'b0;
  end
  idle_inputs();
  default_cfg();
  random_codes();
  wait_cycles(4);
  clear_counts();
  rst_n    = 1'b1;
  mc_rst_n = 1'b1;
  fill();
endtask

task automatic fill();
  u_cfg_if.fill = 1'b1;
  @(negedge clk);
  u_cfg_if.fill = 1'b0;
  foreach (offs_q[c, r]) offs_q[c][r] = '0;
  wait_cycles(2);
endtask

function automatic void check_results(input string where);
  check_drift(where);
  if (got_err_count != exp_err_count) fail($sformatf("%s: %0d count errors, expected %0d", where, got_err_count, exp_err_count));
  if (got_err_limit != exp_err_limit) fail($sformatf("%s: %0d limit errors, expected %0d", where, got_err_limit, exp_err_limit));
  if (got_err_clamp != exp_err_clamp) fail($sformatf("%s: %0d clamp errors, expected %0d", where, got_err_clamp, exp_err_clamp));
  if (got_rounds != exp_rounds) fail($sformatf("%s: %0d round events, expected %0d", where, got_rounds, exp_rounds));
  if (u_stat_if.trk_count != exp_count_stat) fail($sformatf("%s: oscillator counts on the status differ", where));
endfunction

// mrr data of one rank: byte l carries lane l's die in byte mode, byte 1 is not driven by an x16 die
function automatic logic [15:0] mrr_word(input int c, input int r, input logic [MA_W-1:0] ma);
  int shift;
  logic [7:0] byte0;
  logic [7:0] byte1;
  shift = ma == MR_OSC_LO ? 0 : 8;
  byte0 = 8'(die_count[c][r][0] >> shift);
  byte1 = u_cfg_if.cfg.byte_mode ? 8'(die_count[c][r][1] >> shift) : 8'($urandom);
  return {byte1, byte0};
endfunction

// a round as the sequencer runs it: go, the MRR results of the measured ranks, end. Pending write offsets
// land first, in the gaps of the quiesced bus, as they would before the window opens.
task automatic round_start(input logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks, input bit base_mode,
                           input bit settle = 1'b1);
  int waited;
  int reads;
  int writes;
  bit traffic;
  traffic    = traffic_on;
  reads      = busy_hold;
  writes     = wr_hold;
  traffic_on = 1'b0;
  if (settle) begin
    busy_hold = 0;
    wr_hold   = 0;
  end
  waited     = 0;
  while (settle && (pending_offsets() != 0 || outcomes_left() != 0) && waited < 400) begin
    @(negedge clk);
    waited++;
  end
  if (settle && pending_offsets() != 0) begin
    fail($sformatf("write offsets still pending before a round, tracker has %b", u_dut.u_vote.wr_pend_q));
  end
  traffic_on         = traffic;
  busy_hold          = reads;
  wr_hold            = writes;
  owner              = 1'b1;
  u_trk_if.osc_go    = 1'b1;
  u_trk_if.osc_base  = base_mode;
  u_trk_if.osc_ranks = ranks;
  @(negedge clk);
  u_trk_if.osc_go = 1'b0;
endtask

task automatic round_reads(input logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks, input bit strays);
  int rank_list [NUM_CH][$];
  int ma_list   [NUM_CH][$];
  bit left;
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (ranks[c][r] || (strays && $urandom_range(1))) begin
        rank_list[c].push_back(r);
        ma_list[c].push_back(int'(MR_OSC_LO));
        rank_list[c].push_back(r);
        ma_list[c].push_back(int'(MR_OSC_HI));
      end
    end
  end
  do begin
    left = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      mrr_valid[c] = 1'b0;
      mrr_data[c]  = 16'($urandom);
      if (rank_list[c].size() > 0 && $urandom_range(99) < 60) begin
        mrr_valid[c] = 1'b1;
        mrr_rank[c]  = RANK_W'(rank_list[c].pop_front());
        mrr_ma[c]    = MA_W'(ma_list[c].pop_front());
        mrr_data[c]  = mrr_word(c, int'(mrr_rank[c]), mrr_ma[c]);
      end
      left |= rank_list[c].size() > 0;
    end
    @(negedge clk);
  end while (left);
  mrr_valid = '0;
  owner     = 1'b0;
endtask

// the arithmetic ends with the round event within 256 cycles of the window's end, unless a frequency
// change held it
task automatic round_finish(input logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks, input bit base_mode,
                            input bit dropped);
  int waited;
  bit held;
  bit writes;
  u_trk_if.osc_end = 1'b1;
  if (!dropped) ref_round(ranks, base_mode);
  @(negedge clk);
  u_trk_if.osc_end = 1'b0;
  waited = 1;
  held   = 1'b0;
  writes = 1'b0;
  while (!u_trk_if.osc_done && waited < ROUND_LIMIT + 2000) begin
    held |= u_trk_if.fc_busy;
    writes |= u_mon_if.wr_cmd != '0;
    @(negedge clk);
    waited++;
  end
  if (!u_trk_if.osc_done) fail("no osc_done");
  else if (!held && !(base_mode && writes) && waited > ROUND_LIMIT) begin
    fail($sformatf("round done %0d cycles after its end", waited));
  end
  if (!dropped) exp_rounds++;
  wait_cycles(4);
  if (!dropped && !outcome_drop_ok && outcomes_left() != 0) fail($sformatf("%0d die results not seen", outcomes_left()));
  foreach (exp_outcome[c, r, l]) begin
    exp_outcome[c][r][l] = OUT_NONE;
    exp_d0_due[c][r][l]  = 1'b0;
  end
endtask

task automatic run_round(input logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks, input bit base_mode);
  round_start(ranks, base_mode);
  wait_cycles($urandom_range(3));
  round_reads(ranks, 1'b0);
  wait_cycles($urandom_range(3));
  round_finish(ranks, base_mode, 1'b0);
endtask

// ranks a round measures: present and awake
function automatic logic [NUM_CH-1:0][NUM_RANKS-1:0] awake_ranks();
  logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks;
  for (int c = 0; c < NUM_CH; c++) ranks[c] = u_cfg_if.cfg.ranks & ~u_trk_if.sr[c];
  return ranks;
endfunction

// a short window as the sequencer runs it once the controller has quiesced
task automatic run_window();
  bit traffic;
  bit votes;
  int waited;
  traffic    = traffic_on;
  votes      = votes_on;
  traffic_on = 1'b0;
  votes_on   = 1'b0;
  busy_hold  = 0;
  @(negedge clk);
  wr_hold    = 0;
  while (u_mon_if.rd_inflight != '0 || u_mon_if.wr_inflight != '0) @(negedge clk);
  owner = 1'b1;
  wait_cycles(2);
  window_busy    = 1'b1;
  u_trk_if.rd_go = 1'b1;
  ref_flush_start();
  @(negedge clk);
  u_trk_if.rd_go = 1'b0;
  waited = 0;
  while (!u_trk_if.rd_done && waited < WINDOW_LIMIT) begin
    @(negedge clk);
    waited++;
  end
  if (!u_trk_if.rd_done) fail("no rd_done");
  if (flush_left() != 0) fail($sformatf("%0d items pending at go not applied by rd_done", flush_left()));
  window_busy = 1'b0;
  owner       = 1'b0;
  traffic_on  = traffic;
  votes_on    = votes;
endtask

// controller commands as they pass
task automatic mc_command(input int c, input cmd_e cmd, input logic [NUM_RANKS-1:0] cs);
  u_mon_if.mc_cmd_valid[c] = 1'b1;
  u_mon_if.mc_cmd[c]       = cmd;
  u_mon_if.mc_cs[c]        = cs;
  @(negedge clk);
  u_mon_if.mc_cmd_valid[c] = 1'b0;
  u_mon_if.mc_cmd[c]       = CMD_NOP;
  u_mon_if.mc_cs[c]        = '0;
endtask

// no votes, free gaps and a ready store until every step and offset has landed
task automatic drain(input string where);
  int waited;
  traffic_on   = 1'b0;
  votes_on     = 1'b0;
  busy_hold    = 0;
  wr_hold      = 0;
  recenter_pct = 0;
  ready_pct    = 100;
  waited       = 0;
  while ((pending_steps() != 0 || pending_offsets() != 0 || u_mon_if.rd_inflight != '0
      || u_mon_if.wr_inflight != '0) && waited < 400) begin
    @(negedge clk);
    waited++;
  end
  wait_cycles(6);
  if (pending_steps() != 0) fail($sformatf("%s: %0d steps never applied", where, pending_steps()));
  if (pending_offsets() != 0) fail($sformatf("%s: %0d write offsets never applied", where, pending_offsets()));
  check_results(where);
endtask

// waits for a request, and fails after a bound
task automatic expect_osc_req(input int low, input int high, input string what);
  int waited;
  waited = 0;
  while (!u_trk_if.osc_req && waited <= high) begin
    @(negedge clk);
    waited++;
  end
  if (!u_trk_if.osc_req) fail($sformatf("%s: no osc_req within %0d cycles", what, high));
  else if (waited < low) fail($sformatf("%s: osc_req after %0d cycles, expected at least %0d", what, waited, low));
endtask

task automatic expect_no_osc_req(input int cycles, input string what);
  repeat (cycles) begin
    @(negedge clk);
    if (u_trk_if.osc_req) begin
      fail($sformatf("%s: unexpected osc_req", what));
      break;
    end
  end
endtask

// takes the request as the sequencer would
task automatic take_osc_req();
  u_trk_if.osc_go    = 1'b1;
  u_trk_if.osc_base  = 1'b0;
  u_trk_if.osc_ranks = '0;
  @(negedge clk);
  u_trk_if.osc_go  = 1'b0;
  u_trk_if.osc_end = 1'b1;
  @(negedge clk);
  u_trk_if.osc_end = 1'b0;
  while (!u_trk_if.osc_done) @(negedge clk);
  exp_rounds++;
  @(negedge clk);
endtask
