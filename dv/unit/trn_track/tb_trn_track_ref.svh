// reference of the read loops, the write offsets, the drift state, the rank state and the requests

localparam int DIES = NUM_CH * NUM_RANKS * LANES;
localparam int OUT_NONE = 0;
localparam int OUT_SET = 1;
localparam int OUT_DROP = 2;

int                                       ref_vote      [NUM_CH][NUM_RANKS][LANES][LOOPS];
int                                       ref_pend      [NUM_CH][NUM_RANKS][LANES][LOOPS];
int                                       ref_age       [NUM_CH][NUM_RANKS][LANES][LOOPS];
bit                                       ref_flush     [NUM_CH][NUM_RANKS][LANES][LOOPS];
bit                                       ref_held      [NUM_CH][NUM_RANKS][LANES][LOOPS];
bit                                       ref_wpend     [NUM_CH][NUM_RANKS][LANES];
int                                       ref_wval      [NUM_CH][NUM_RANKS][LANES];
int                                       ref_wage      [NUM_CH][NUM_RANKS][LANES];
bit                                       ref_wflush    [NUM_CH][NUM_RANKS][LANES];
bit                                       ref_wheld     [NUM_CH][NUM_RANKS][LANES];
int                                       ref_off_wr    [NUM_CH][NUM_RANKS][LANES];
int                                       ref_off_rd    [NUM_CH][NUM_RANKS][LANES];
int                                       ref_off_gate  [NUM_CH][NUM_RANKS][LANES];
int                                       ref_e         [NUM_CH][NUM_RANKS][LANES][LOOPS];
int                                       ref_d         [NUM_CH][NUM_RANKS][LANES];
bit                                       ref_measured  [NUM_CH][NUM_RANKS][LANES];
int                                       ref_cand      [NUM_CH][NUM_RANKS][LANES];
bit                                       ref_cand_valid[NUM_CH][NUM_RANKS][LANES];
int                                       exp_outcome   [NUM_CH][NUM_RANKS][LANES];
int                                       exp_offset    [NUM_CH][NUM_RANKS][LANES];
bit                                       exp_d0_due    [NUM_CH][NUM_RANKS][LANES];
int                                       exp_m         [NUM_CH][NUM_RANKS][LANES];
logic [NUM_CH-1:0][NUM_RANKS-1:0]         ref_sr;
rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]  ref_q;
int                                       exp_err_count;
int                                       exp_err_limit;
int                                       exp_err_clamp;
int                                       exp_rounds;
int                                       exp_confirms;
int                                       steps_applied;
int                                       steps_raised;
int                                       offsets_applied;
int                                       outcomes_dropped;
bit                                       outcome_drop_ok;
bit                                       timed_out_q;
bit                                       window_busy;
bit                                       rd_go_q;
bit                                       live_q;
bit                                       step_live_q;
logic [SP_W-1:0]                          ref_sp_q;
bit                                       window_busy_q;
bit                                       move_due_q;
int                                       move_due_c;
int                                       move_due_r;
int                                       move_due_l;
int                                       move_due_p;
int                                       move_due_dir;

function automatic int sat16(input longint value);
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return int'(value);
endfunction

function automatic int code_ps_now();
  return active_sp < SP_W'(NUM_SP) ? int'(u_cfg_if.cfg.sp[active_sp].code_ps) : 0;
endfunction

// offset of a drift value against its reference, rounded half up and saturated
function automatic int offset_of(input longint value, input longint reference, input int scale, input bit zero);
  longint product;
  longint whole;
  if (zero) return 0;
  product = longint'(scale) * (value - reference);
  whole   = (product + (longint'(1) << 15)) >>> 16;
  if (whole > 255) return 255;
  if (whole < -256) return -256;
  return int'(whole);
endfunction

// measured delay in 1/16 ps, saturated
function automatic int measured_delay(input int count);
  longint quotient;
  quotient = (longint'(u_cfg_if.cfg.sp[active_sp].osc_ps) * 8) / count;
  return quotient > 65535 ? 65535 : int'(quotient);
endfunction

// the store holds a channel's tracked read codes under a read burst or command, and its write dq codes
// under a write burst or command
function automatic bit rd_held(input int c);
  return u_mon_if.rd_inflight[c] || u_mon_if.rd_cmd[c];
endfunction

function automatic bit wr_held(input int c);
  return u_mon_if.wr_inflight[c] || u_mon_if.wr_cmd[c];
endfunction

// the reference write of a base round, offered by the tracker and waiting for a write gap
function automatic bit base_wait(input int c, input int r, input int l);
  return rst_n && u_dut.round_wr_wait && !u_trk_if.osc_abort && int'(u_dut.round_die) == (c * NUM_RANKS + r) * LANES + l;
endfunction

// a step or offset is overdue while it is pending, or taken and still held off the outputs
function automatic bit ref_timed_out();
  int gap_timeout;
  gap_timeout = int'(u_cfg_if.cfg.gap_timeout);
  if (gap_timeout == 0) return 1'b0;
  foreach (ref_pend[c, r, l, p]) begin
    if ((ref_pend[c][r][l][p] != 0 || (ref_held[c][r][l][p] && rd_held(c))) && ref_age[c][r][l][p] >= gap_timeout) begin
      return 1'b1;
    end
  end
  foreach (ref_wpend[c, r, l]) begin
    if ((ref_wpend[c][r][l] || base_wait(c, r, l) || (ref_wheld[c][r][l] && wr_held(c)))
        && ref_wage[c][r][l] >= gap_timeout) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic int held_items();
  int count;
  count = 0;
  foreach (ref_held[c, r, l, p]) if (ref_held[c][r][l][p]) count++;
  foreach (ref_wheld[c, r, l]) if (ref_wheld[c][r][l]) count++;
  return count;
endfunction

function automatic int pending_steps();
  int count;
  count = 0;
  foreach (ref_pend[c, r, l, p]) if (ref_pend[c][r][l][p] != 0) count++;
  return count;
endfunction

function automatic int pending_offsets();
  int count;
  count = 0;
  foreach (ref_wpend[c, r, l]) if (ref_wpend[c][r][l]) count++;
  return count;
endfunction

function automatic int outcomes_left();
  int count;
  count = 0;
  foreach (exp_outcome[c, r, l]) if (exp_outcome[c][r][l] != OUT_NONE || exp_d0_due[c][r][l]) count++;
  return count;
endfunction

// step and offset effects on the reference, in the order of the edges that take them
always @(posedge clk) begin : ref_loops
  bit taken        [NUM_CH][NUM_RANKS][LANES][LOOPS];
  bit wr_taken     [NUM_CH][NUM_RANKS][LANES];
  bit d0_taken     [NUM_CH][NUM_RANKS][LANES];
  bit waiting;
  bit held;
  bit based;
  bit clamp;
  bit timed_out;
  bit sp_changed;
  bit clear;
  bit drop;
  bit enabled;
  bit hit;
  bit late;
  bit set;
  int dir;
  int kept;
  int vote;
  int threshold;
  int code;
  int c;
  int r;
  int l;
  int p;

  // a move reported by the store: a step taken at the last edge, or a re-centring result
  if (move_due_q) begin
    if (!u_drift_if.move_valid || int'(u_drift_if.move_ch) != move_due_c || int'(u_drift_if.move_rank) != move_due_r
        || int'(u_drift_if.move_lane) != move_due_l || int'(u_drift_if.move_gate) != move_due_p
        || int'($signed(u_drift_if.move)) != move_due_dir) begin
      fail("move of an applied step not reported as expected");
    end
    ref_e[move_due_c][move_due_r][move_due_l][move_due_p] =
        sat16(longint'(ref_e[move_due_c][move_due_r][move_due_l][move_due_p]) + move_due_dir * code_ps_now());
  end
  move_due_q = 1'b0;
  if (u_drift_if.move_valid && injected_q) begin
    c = int'(u_drift_if.move_ch);
    r = int'(u_drift_if.move_rank);
    l = int'(u_drift_if.move_lane);
    ref_off_rd[c][r][l] += int'($signed(u_drift_if.move));
    ref_e[c][r][l][0] = sat16(longint'(ref_e[c][r][l][0]) + int'($signed(u_drift_if.move)) * code_ps_now());
  end

  // requests against the state before this edge, and a change of set point drops every step
  sp_changed = active_sp != ref_sp_q;
  ref_sp_q   = active_sp;
  drop       = !mc_rst_n || sp_changed || u_trk_if.fc_busy || u_cfg_if.fill;
  clear      = !rst_n || drop;
  timed_out  = ref_timed_out();
  // the request follows the overdue items, and rests while a window applies them
  if (rst_n && mc_rst_n) begin
    if (u_trk_if.rd_req && !timed_out_q) fail("read request with nothing past the gap timeout");
    if (u_trk_if.rd_req && window_busy_q) fail("read request during the step window");
    if (timed_out_q && step_live_q && !window_busy_q && !rd_go_q && !u_trk_if.rd_req) begin
      fail("no read request for an item past the gap timeout");
    end
  end
  if (!live_q && rst_n && (u_trk_if.rd_req || u_trk_if.osc_req)) fail("request after a controller reset");
  if (live_q && !step_live_q && rst_n && u_trk_if.rd_req) fail("read request after a set point change or a drop");
  timed_out_q   = timed_out;
  rd_go_q       = u_trk_if.rd_go;
  live_q        = rst_n && mc_rst_n;
  step_live_q   = live_q && !clear;
  window_busy_q = window_busy;

  // an accepted step must be pending in the reference, and is refused at a clamp
  foreach (taken[c2, r2, l2, p2]) taken[c2][r2][l2][p2] = 1'b0;
  foreach (wr_taken[c2, r2, l2]) wr_taken[c2][r2][l2] = 1'b0;
  foreach (d0_taken[c2, r2, l2]) d0_taken[c2][r2][l2] = 1'b0;
  if (u_code_if.valid && u_code_if.field inside {F_RD_OFF, F_GATE_OFF}) begin
    c = int'(u_code_if.ch);
    if (u_mon_if.rd_inflight[c]) fail($sformatf("read step on channel %0d during a read", c));
  end
  if (u_code_if.valid && u_code_if.field inside {F_WR_OFF, F_D0}) begin
    c = int'(u_code_if.ch);
    if (u_mon_if.wr_inflight[c]) fail($sformatf("write offset on channel %0d during a write", c));
  end
  if (u_code_if.valid && u_trk_if.fc_busy) fail("code write during a frequency change");
  if (u_code_if.valid && ready && u_code_if.field inside {F_RD_OFF, F_GATE_OFF}) begin
    if (sp_changed) fail("read step in a set point change");
    c   = int'(u_code_if.ch);
    r   = int'(u_code_if.rank);
    l   = int'(u_code_if.index);
    p   = u_code_if.field == F_GATE_OFF;
    dir = u_code_if.value == 16'h0001 ? 1 : (u_code_if.value == 16'hffff ? -1 : 0);
    if (ref_pend[c][r][l][p] != dir) begin
      fail($sformatf("step %0d on ch %0d rank %0d lane %0d loop %0d, reference has %0d pending", dir, c, r, l, p,
                     ref_pend[c][r][l][p]));
    end
    taken[c][r][l][p] = 1'b1;
    steps_applied++;
    if (p == 1) begin
      code  = int'(ref_q[c][r].gate[l]) + ref_off_gate[c][r][l];
      clamp = (dir > 0 && (code >= 255 || ref_off_gate[c][r][l] == 255))
          || (dir < 0 && (code <= 0 || ref_off_gate[c][r][l] == -256));
      if (!clamp) ref_off_gate[c][r][l] += dir;
    end else begin
      code  = int'(ref_q[c][r].rd_dqs[l]) + ref_off_rd[c][r][l];
      clamp = (dir > 0 && (code >= 255 || ref_off_rd[c][r][l] == 255))
          || (dir < 0 && (code <= 0 || ref_off_rd[c][r][l] == -256));
      if (!clamp) ref_off_rd[c][r][l] += dir;
    end
    if (clamp) exp_err_clamp++;
    else begin
      move_due_q   = 1'b1;
      move_due_c   = c;
      move_due_r   = r;
      move_due_l   = l;
      move_due_p   = p;
      move_due_dir = dir;
    end
  end

  // an accepted write offset must be the pending one, and a base result the measured delay
  if (u_code_if.valid && ready && u_code_if.field == F_WR_OFF) begin
    c = int'(u_code_if.ch);
    r = int'(u_code_if.rank);
    l = int'(u_code_if.index);
    if (!ref_wpend[c][r][l]) fail($sformatf("write offset on ch %0d rank %0d lane %0d with none pending", c, r, l));
    else if (int'($signed(u_code_if.value)) != ref_wval[c][r][l]) begin
      fail($sformatf("write offset %0d on ch %0d rank %0d lane %0d, expected %0d", $signed(u_code_if.value), c, r, l,
                     ref_wval[c][r][l]));
    end
    wr_taken[c][r][l] = 1'b1;
    offsets_applied++;
    ref_off_wr[c][r][l] = int'($signed(u_code_if.value));
    clamp = 1'b0;
    for (int b = 0; b < LANE_BITS; b++) begin
      code = int'(ref_q[c][r].wr_dq[l][b]) + ref_off_wr[c][r][l];
      if (code < 0 || code > 255) clamp = 1'b1;
    end
    if (clamp) exp_err_clamp++;
  end
  if (u_code_if.valid && ready && u_code_if.field == F_D0) begin
    c = int'(u_code_if.ch);
    r = int'(u_code_if.rank);
    l = int'(u_code_if.index);
    if (!exp_d0_due[c][r][l]) fail($sformatf("reference write on ch %0d rank %0d lane %0d not expected", c, r, l));
    else if (int'(u_code_if.value) != exp_m[c][r][l]) begin
      fail($sformatf("reference %0d on ch %0d rank %0d lane %0d, expected %0d", u_code_if.value, c, r, l,
                     exp_m[c][r][l]));
    end
    exp_d0_due[c][r][l] = 1'b0;
    d0_taken[c][r][l]   = 1'b1;
    ref_q[c][r].d0[l]   = u_code_if.value;
    ref_off_wr[c][r][l] = 0;
  end

  // vote counters and pending steps
  foreach (ref_vote[c2, r2, l2, p2]) begin
    enabled   = p2 == 1 ? u_cfg_if.cfg.gate_en : u_cfg_if.cfg.rd_en;
    threshold = p2 == 1 ? int'(u_cfg_if.cfg.gate_threshold) : int'(u_cfg_if.cfg.vote_threshold);
    waiting = ref_pend[c2][r2][l2][p2] != 0 || ref_held[c2][r2][l2][p2];
    held    = !drop && (taken[c2][r2][l2][p2] || (ref_held[c2][r2][l2][p2] && rd_held(c2)));
    ref_held[c2][r2][l2][p2] = held;
    if (clear || !enabled) begin
      ref_vote[c2][r2][l2][p2] = 0;
      ref_pend[c2][r2][l2][p2] = 0;
      if (!waiting || !held || !rst_n) ref_age[c2][r2][l2][p2] = 0;
      else if (ref_age[c2][r2][l2][p2] < 65535) ref_age[c2][r2][l2][p2]++;
      if (!held || !u_mon_if.owner) ref_flush[c2][r2][l2][p2] = 1'b0;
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
    if (!waiting || (ref_pend[c2][r2][l2][p2] == 0 && !held)) ref_age[c2][r2][l2][p2] = 0;
    else if (ref_age[c2][r2][l2][p2] < 65535) ref_age[c2][r2][l2][p2]++;
    if ((ref_pend[c2][r2][l2][p2] == 0 && !held) || !u_mon_if.owner) ref_flush[c2][r2][l2][p2] = 1'b0;
  end

  // pending write offsets: the round's result for a die arrives when the tracker has computed it
  foreach (ref_wpend[c2, r2, l2]) begin
    hit = u_dut.off_valid && int'(u_dut.off_die) == (c2 * NUM_RANKS + r2) * LANES + l2;
    set = hit && u_dut.off_keep;
    if (hit && rst_n) begin
      if (exp_outcome[c2][r2][l2] == OUT_NONE) fail($sformatf("offset result for ch %0d rank %0d lane %0d not expected", c2, r2, l2));
      else if (set && exp_outcome[c2][r2][l2] != OUT_SET) fail($sformatf("offset for ch %0d rank %0d lane %0d, expected a drop", c2, r2, l2));
      else if (!set && exp_outcome[c2][r2][l2] != OUT_DROP) begin
        fail($sformatf("offset drop for ch %0d rank %0d lane %0d, expected %0d", c2, r2, l2, exp_offset[c2][r2][l2]));
      end else if (set && int'($signed(u_dut.off_value)) != exp_offset[c2][r2][l2]) begin
        fail($sformatf("offset %0d for ch %0d rank %0d lane %0d, expected %0d", $signed(u_dut.off_value), c2, r2, l2,
                       exp_offset[c2][r2][l2]));
      end
      exp_outcome[c2][r2][l2] = OUT_NONE;
    end
    if (clear) begin
      ref_wpend[c2][r2][l2]  = 1'b0;
      ref_wheld[c2][r2][l2]  = !drop && ref_wheld[c2][r2][l2] && wr_held(c2);
      ref_wage[c2][r2][l2]   = 0;
      ref_wflush[c2][r2][l2] = 1'b0;
      continue;
    end
    waiting = ref_wpend[c2][r2][l2] || ref_wheld[c2][r2][l2] || base_wait(c2, r2, l2);
    held    = wr_taken[c2][r2][l2] || d0_taken[c2][r2][l2] || (ref_wheld[c2][r2][l2] && wr_held(c2));
    based   = base_wait(c2, r2, l2) && !d0_taken[c2][r2][l2];
    ref_wheld[c2][r2][l2] = held;
    kept = !wr_taken[c2][r2][l2] && ref_wpend[c2][r2][l2];
    if (set) begin
      ref_wval[c2][r2][l2]  = int'($signed(u_dut.off_value));
      ref_wpend[c2][r2][l2] = 1'b1;
    end else begin
      ref_wpend[c2][r2][l2] = kept && !hit;
    end
    if (!waiting || (!ref_wpend[c2][r2][l2] && !held && !based)) ref_wage[c2][r2][l2] = 0;
    else if (ref_wage[c2][r2][l2] < 65535) ref_wage[c2][r2][l2]++;
    if ((!ref_wpend[c2][r2][l2] && !held && !based) || !u_mon_if.owner) ref_wflush[c2][r2][l2] = 1'b0;
  end

  // a fill clears the drift state and the offsets
  if (u_cfg_if.fill) ref_fill();
end

// rank power state from the passing commands, through the unit's reset
always @(posedge clk) begin : ref_rank
  logic [NUM_CH-1:0][NUM_RANKS-1:0] next_sr;
  if (mc_rst_n_q && u_trk_if.sr != ref_sr) fail($sformatf("rank state %b, expected %b", u_trk_if.sr, ref_sr));
  if (mc_rst_n_q && u_stat_if.trk_sr != ref_sr) fail("rank state on the status differs");
  next_sr = ref_sr;
  for (int c = 0; c < NUM_CH; c++) begin
    if (u_mon_if.mc_cmd_valid[c] && u_mon_if.mc_cmd[c] == CMD_SRE) next_sr[c] |= u_mon_if.mc_cs[c];
    if (u_mon_if.mc_cmd_valid[c] && u_mon_if.mc_cmd[c] == CMD_SRX) begin
      next_sr[c] &= ~u_mon_if.mc_cs[c];
    end
  end
  if (!mc_rst_n) next_sr = '0;
  ref_sr = next_sr;
end

task automatic ref_fill();
  foreach (ref_d[c, r, l]) begin
    ref_d[c][r][l]          = 0;
    ref_measured[c][r][l]   = 1'b0;
    ref_cand_valid[c][r][l] = 1'b0;
    ref_off_wr[c][r][l]     = 0;
    ref_off_rd[c][r][l]     = 0;
    ref_off_gate[c][r][l]   = 0;
    ref_e[c][r][l][0]       = 0;
    ref_e[c][r][l][1]       = 0;
  end
endtask

// everything pending or held at go is on the outputs before done
task automatic ref_flush_start();
  foreach (ref_flush[c, r, l, p]) ref_flush[c][r][l][p] = ref_pend[c][r][l][p] != 0 || ref_held[c][r][l][p];
  foreach (ref_wflush[c, r, l]) ref_wflush[c][r][l] = ref_wpend[c][r][l] || ref_wheld[c][r][l] || base_wait(c, r, l);
endtask

function automatic int flush_left();
  int count;
  count = 0;
  foreach (ref_flush[c, r, l, p]) if (ref_flush[c][r][l][p]) count++;
  foreach (ref_wflush[c, r, l]) if (ref_wflush[c][r][l]) count++;
  return count;
endfunction

// oscillator round expected from the die counts
int                                       die_count [NUM_CH][NUM_RANKS][LANES];
logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CNT_W-1:0] exp_count_stat;

function automatic int lane_count(input int c, input int r, input int l);
  if (!u_cfg_if.cfg.byte_mode) return die_count[c][r][0];
  return die_count[c][r][l];
endfunction

function automatic int distance(input int a, input int b);
  return a > b ? a - b : b - a;
endfunction

task automatic ref_round(input logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks, input bit base_mode);
  int count;
  int m;
  int limit;
  int threshold;
  int offset;
  bit changed;
  limit     = 16 * int'(u_cfg_if.cfg.osc_limit);
  threshold = u_cfg_if.cfg.osc_threshold == '0 ? 1 : int'(u_cfg_if.cfg.osc_threshold);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!ranks[c][r]) continue;
      for (int l = 0; l < LANES; l++) begin
        count = lane_count(c, r, l);
        exp_count_stat[c][r][l] = CNT_W'(count);
        if (count == 0 || count == 65535) begin
          exp_err_count++;
          continue;
        end
        m = measured_delay(count);
        exp_m[c][r][l] = m;
        changed = 1'b0;
        if (base_mode) begin
          ref_d[c][r][l]          = m;
          ref_measured[c][r][l]   = 1'b1;
          ref_cand_valid[c][r][l] = 1'b0;
          exp_d0_due[c][r][l]     = 1'b1;
          exp_outcome[c][r][l]    = OUT_DROP;
          continue;
        end
        if (!ref_measured[c][r][l] || distance(m, ref_d[c][r][l]) <= limit) begin
          changed = !ref_measured[c][r][l] || m != ref_d[c][r][l];
          ref_cand_valid[c][r][l] = 1'b0;
        end else if (ref_cand_valid[c][r][l] && distance(m, ref_cand[c][r][l]) <= limit) begin
          changed = 1'b1;
          ref_cand_valid[c][r][l] = 1'b0;
        end else begin
          ref_cand[c][r][l]       = m;
          ref_cand_valid[c][r][l] = 1'b1;
          exp_err_limit++;
          exp_confirms++;
          continue;
        end
        ref_measured[c][r][l] = 1'b1;
        ref_d[c][r][l]        = m;
        if (!changed) continue;
        offset = offset_of(m, ref_q[c][r].d0[l], int'(u_cfg_if.cfg.sp[active_sp].code_scale), ref_q[c][r].d0[l] == '0);
        exp_offset[c][r][l]  = offset;
        exp_outcome[c][r][l] = distance(offset, ref_off_wr[c][r][l]) >= threshold ? OUT_SET : OUT_DROP;
      end
    end
  end
endtask

// drift state and offsets against the reference, once nothing is on its way
function automatic void check_drift(input string where);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (int'(u_drift_if.d[c][r][l]) != ref_d[c][r][l]) begin
          fail($sformatf("%s: ch %0d rank %0d lane %0d delay %0d, expected %0d", where, c, r, l, u_drift_if.d[c][r][l],
                         ref_d[c][r][l]));
        end
        if (int'($signed(u_drift_if.e_rd[c][r][l])) != ref_e[c][r][l][0]) begin
          fail($sformatf("%s: ch %0d rank %0d lane %0d read sum %0d, expected %0d", where, c, r, l,
                         $signed(u_drift_if.e_rd[c][r][l]), ref_e[c][r][l][0]));
        end
        if (int'($signed(u_drift_if.e_gate[c][r][l])) != ref_e[c][r][l][1]) begin
          fail($sformatf("%s: ch %0d rank %0d lane %0d gate sum %0d, expected %0d", where, c, r, l,
                         $signed(u_drift_if.e_gate[c][r][l]), ref_e[c][r][l][1]));
        end
        if (off_of(offs_q[c][r].wr_dq[l]) != ref_off_wr[c][r][l]) begin
          fail($sformatf("%s: ch %0d rank %0d lane %0d write offset %0d, expected %0d", where, c, r, l,
                         off_of(offs_q[c][r].wr_dq[l]), ref_off_wr[c][r][l]));
        end
        if (off_of(offs_q[c][r].rd_dqs[l]) != ref_off_rd[c][r][l]) begin
          fail($sformatf("%s: ch %0d rank %0d lane %0d read offset %0d, expected %0d", where, c, r, l,
                         off_of(offs_q[c][r].rd_dqs[l]), ref_off_rd[c][r][l]));
        end
        if (off_of(offs_q[c][r].gate[l]) != ref_off_gate[c][r][l]) begin
          fail($sformatf("%s: ch %0d rank %0d lane %0d gate offset %0d, expected %0d", where, c, r, l,
                         off_of(offs_q[c][r].gate[l]), ref_off_gate[c][r][l]));
        end
        if (store_q[c][r].d0[l] != ref_q[c][r].d0[l]) begin
          fail($sformatf("%s: ch %0d rank %0d lane %0d d0 %0d, expected %0d", where, c, r, l, store_q[c][r].d0[l],
                         ref_q[c][r].d0[l]));
        end
      end
    end
  end
endfunction
