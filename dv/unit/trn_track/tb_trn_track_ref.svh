// reference of the read loops, the rank state and the requests

int                                       ref_vote      [NUM_CH][NUM_RANKS][LANES][LOOPS];
int                                       ref_pend      [NUM_CH][NUM_RANKS][LANES][LOOPS];
int                                       ref_age       [NUM_CH][NUM_RANKS][LANES][LOOPS];
bit                                       ref_flush     [NUM_CH][NUM_RANKS][LANES][LOOPS];
logic [NUM_CH-1:0][NUM_RANKS-1:0]         ref_sr;
rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]  ref_q;
int                                       exp_err_count;
int                                       exp_err_limit;
int                                       exp_err_clamp;
int                                       exp_rounds;
int                                       steps_applied;
int                                       steps_raised;
bit                                       timed_out_q;
bit                                       window_busy;
bit                                       rd_go_q;
bit                                       live_q;
bit                                       step_live_q;
logic [SP_W-1:0]                          ref_sp_q;
bit                                       window_busy_q;

function automatic bit ref_timed_out();
  int gap_timeout;
  gap_timeout = int'(u_cfg_if.cfg.gap_timeout);
  if (gap_timeout == 0) return 1'b0;
  foreach (ref_pend[c, r, l, p]) begin
    if (ref_pend[c][r][l][p] != 0 && ref_age[c][r][l][p] >= gap_timeout) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int pending_steps();
  int count;
  count = 0;
  foreach (ref_pend[c, r, l, p]) if (ref_pend[c][r][l][p] != 0) count++;
  return count;
endfunction

always @(posedge clk) begin : ref_loops
  bit taken        [NUM_CH][NUM_RANKS][LANES][LOOPS];
  bit clamp;
  bit timed_out;
  bit sp_changed;
  bit enabled;
  bit hit;
  bit late;
  int dir;
  int kept;
  int vote;
  int threshold;
  int c;
  int r;
  int l;
  int p;

  // requests against the state before this edge, and a change of set point drops every step
  sp_changed = active_sp != ref_sp_q;
  ref_sp_q   = rst_n ? active_sp : '0;
  timed_out  = ref_timed_out();
  // the request follows the overdue steps, and rests while a window applies them
  if (rst_n && mc_rst_n) begin
    if (u_trk_if.rd_req && !timed_out_q) fail("read request with no step past the gap timeout");
    if (u_trk_if.rd_req && window_busy_q) fail("read request during the read-step window");
    if (timed_out_q && step_live_q && !window_busy_q && !rd_go_q && !u_trk_if.rd_req) begin
      fail("no read request for a step past the gap timeout");
    end
  end
  if (!live_q && rst_n && (u_trk_if.rd_req || u_trk_if.osc_req)) fail("request after a controller reset");
  if (live_q && !step_live_q && rst_n && u_trk_if.rd_req) fail("read request after a set point change");
  timed_out_q   = timed_out;
  rd_go_q       = u_trk_if.rd_go;
  live_q        = rst_n && mc_rst_n;
  step_live_q   = live_q && !sp_changed;
  window_busy_q = window_busy;

  // an accepted step must be pending in the reference
  foreach (taken[c2, r2, l2, p2]) taken[c2][r2][l2][p2] = 1'b0;
  if (u_code_if.valid && u_code_if.field inside {F_RD_DQS, F_GATE}) begin
    c = int'(u_code_if.ch);
    if (u_mon_if.rd_inflight[c] || u_mon_if.rd_cmd[c]) fail($sformatf("read step on channel %0d during a read", c));
  end
  if (u_code_if.valid && ready && u_code_if.field inside {F_RD_DQS, F_GATE}) begin
    if (sp_changed) fail("read step in a set point change");
    c   = int'(u_code_if.ch);
    r   = int'(u_code_if.rank);
    l   = int'(u_code_if.index);
    p   = u_code_if.field == F_GATE;
    dir = u_code_if.value == 16'h0001 ? 1 : (u_code_if.value == 16'hffff ? -1 : 0);
    if (dir == 0) fail($sformatf("read step of value %h", u_code_if.value));
    if (ref_pend[c][r][l][p] != dir) begin
      fail($sformatf("step %0d on ch %0d rank %0d lane %0d loop %0d, reference has %0d pending", dir, c, r, l, p,
                     ref_pend[c][r][l][p]));
    end
    taken[c][r][l][p] = 1'b1;
    steps_applied++;
    clamp = 1'b0;
    if (p == 1) ref_q[c][r].gate[l] = add_code(ref_q[c][r].gate[l], dir, clamp);
    else ref_q[c][r].rd_dqs[l] = add_code(ref_q[c][r].rd_dqs[l], dir, clamp);
    if (clamp) exp_err_clamp++;
  end

  // vote counters and pending steps
  foreach (ref_vote[c2, r2, l2, p2]) begin
    enabled   = p2 == 1 ? u_cfg_if.cfg.gate_en : u_cfg_if.cfg.rd_en;
    threshold = p2 == 1 ? int'(u_cfg_if.cfg.gate_threshold) : int'(u_cfg_if.cfg.vote_threshold);
    if (!rst_n || !mc_rst_n || sp_changed || !enabled) begin
      ref_vote[c2][r2][l2][p2]  = 0;
      ref_pend[c2][r2][l2][p2]  = 0;
      ref_age[c2][r2][l2][p2]   = 0;
      ref_flush[c2][r2][l2][p2] = 1'b0;
      continue;
    end
    kept = taken[c2][r2][l2][p2] ? 0 : ref_pend[c2][r2][l2][p2];
    hit  = (p2 == 1 ? gate_valid[c2][l2] : pd_valid[c2][l2]) && int'(vote_rank[c2]) == r2 && !u_mon_if.owner;
    late = p2 == 1 ? gate_late[c2][l2] : pd_late[c2][l2];
    ref_pend[c2][r2][l2][p2] = kept;
    if (hit) begin
      vote = ref_vote[c2][r2][l2][p2] + (late ? 1 : -1);
      if (vote > 127) vote = 127;
      if (vote < -128) vote = -128;
      dir = late ? 1 : -1;
      if (threshold != 0 && (late ? vote : -vote) >= threshold) begin
        ref_vote[c2][r2][l2][p2] = 0;
        steps_raised++;
        ref_pend[c2][r2][l2][p2] = (kept == -dir) ? 0 : dir;
      end else begin
        ref_vote[c2][r2][l2][p2] = vote;
      end
    end
    if (ref_pend[c2][r2][l2][p2] == 0 || kept == 0) ref_age[c2][r2][l2][p2] = 0;
    else if (ref_age[c2][r2][l2][p2] < 65535) ref_age[c2][r2][l2][p2]++;
    if (ref_pend[c2][r2][l2][p2] == 0 || !u_mon_if.owner) ref_flush[c2][r2][l2][p2] = 1'b0;
  end
end

// rank power state from the passing commands
always @(posedge clk) begin : ref_rank
  logic [NUM_CH-1:0][NUM_RANKS-1:0] next_sr;
  if (rst_n && u_trk_if.sr != ref_sr) fail($sformatf("rank state %b, expected %b", u_trk_if.sr, ref_sr));
  if (rst_n && u_stat_if.trk_sr != ref_sr) fail("rank state on the status differs");
  next_sr = ref_sr;
  for (int c = 0; c < NUM_CH; c++) begin
    if (u_mon_if.mc_cmd_valid[c] && u_mon_if.mc_cmd[c] == CMD_SRE) next_sr[c] |= u_mon_if.mc_cs[c];
    if (u_mon_if.mc_cmd_valid[c] && u_mon_if.mc_cmd[c] == CMD_SRX) begin
      next_sr[c] &= ~u_mon_if.mc_cs[c];
    end
  end
  if (!rst_n || !mc_rst_n) next_sr = '0;
  ref_sr = next_sr;
end

// every step pending at go is applied before done
task automatic ref_flush_start();
  foreach (ref_flush[c, r, l, p]) ref_flush[c][r][l][p] = ref_pend[c][r][l][p] != 0;
endtask

function automatic int flush_left();
  int count;
  count = 0;
  foreach (ref_flush[c, r, l, p]) if (ref_flush[c][r][l][p]) count++;
  return count;
endfunction

// oscillator round expected from the die counts
int                                       die_count [NUM_CH][NUM_RANKS][LANES];
logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CNT_W-1:0] exp_count_stat;

function automatic int lane_count(input int c, input int r, input int l);
  if (!u_cfg_if.cfg.byte_mode) return die_count[c][r][0];
  return die_count[c][r][l];
endfunction

task automatic ref_round(input logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks, input bit base_mode);
  int count;
  int k;
  int base;
  int limit;
  int threshold;
  longint product;
  longint target;
  longint change;
  longint size;
  bit clamp;
  limit     = int'(u_cfg_if.cfg.osc_limit);
  threshold = int'(u_cfg_if.cfg.osc_threshold);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!ranks[c][r]) continue;
      for (int l = 0; l < LANES; l++) begin
        count = lane_count(c, r, l);
        exp_count_stat[c][r][l] = CNT_W'(count);
        if (base_mode) begin
          if (count == 0 || count == 65535) exp_err_count++;
          else begin
            ref_q[c][r].base[l]        = CNT_W'(count);
            ref_q[c][r].osc_applied[l] = '0;
          end
          continue;
        end
        k    = int'(ref_q[c][r].k[l]);
        base = int'(ref_q[c][r].base[l]);
        if (k == 0) continue;
        if (count == 0 || count == 65535) begin
          exp_err_count++;
          continue;
        end
        product = longint'(k) * longint'(base - count);
        target  = product >>> K_FRAC;
        change  = target - longint'($signed(ref_q[c][r].osc_applied[l]));
        size    = change < 0 ? -change : change;
        if (size > limit) begin
          exp_err_limit++;
          continue;
        end
        if (change == 0 || size < threshold) continue;
        clamp = 1'b0;
        for (int b = 0; b < LANE_BITS; b++) begin
          ref_q[c][r].wr_dq[l][b] = add_code(ref_q[c][r].wr_dq[l][b], int'(change), clamp);
        end
        if (clamp) exp_err_clamp++;
        ref_q[c][r].osc_applied[l] = add_applied(ref_q[c][r].osc_applied[l], int'(change));
      end
    end
  end
endtask
