// random regression over the modes, data-bus stream

localparam logic [AXI_ADDR_W-1:0] REGRESS_BASE = 34'h0040_0000;
localparam longint REGRESS_SPAN = 131072;

// mode of the run
int regress_sp;
int regress_byte;
int regress_ranks;
int regress_per_bank;

// stimulus processes
bit regress_running;
bit regress_be_pause;
bit regress_hp_pause;
bit regress_hp_busy;
int regress_hp_port;
bit regress_hp_bound;
bit regress_all_bank_only;
bit regress_refab_bound;
int regress_max_open;

// self-refresh request in progress
bit regress_disturbed;
int regress_disturb_count;
bit regress_switching;

// switch windows, from the request to the end of the blackout, -1 while open
longint switch_start[$];
longint switch_end[$];

// high-priority probes per set point
longint hp_alone[NUM_SP];
longint hp_worst[NUM_SP];
int     hp_probes[NUM_SP];
int     hp_excluded_switch;
int     hp_excluded_sr;
int     hp_misses;
string  hp_miss_log[$];

// phy commands of the last few thousand cycles, for the cause of a miss
typedef struct {
  longint               cycle;
  cmd_e                 code;
  logic [NUM_RANKS-1:0] cs;
  logic [BANK_W-1:0]    bank;
  logic [MA_W-1:0]      ma;
} regress_cmd_t;

bit           regress_cmd_log_on;
regress_cmd_t regress_cmd_log[NUM_CH][$];
longint       regress_handshake_cycle = -1;
longint       regress_traffic_after_handshake = -1;
longint       regress_last_traffic = -1;
bit           regress_init_start_q;

always @(posedge clk) begin
  if (rst_n) begin
    if (phy_init_start === 1'b1 && !regress_init_start_q) begin
      regress_handshake_cycle = cycle;
      regress_traffic_after_handshake = -1;
    end
    regress_init_start_q = phy_init_start === 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (tb_top.phy_cmd_valid[ch] !== 1'b1) continue;
      if (tb_top.phy_cmd[ch] inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR}) begin
        regress_last_traffic = cycle;
        if (regress_handshake_cycle >= 0 && regress_traffic_after_handshake < 0) begin
          regress_traffic_after_handshake = cycle;
        end
      end
      if (regress_cmd_log_on) begin
        regress_cmd_log[ch].push_back('{cycle, cmd_e'(tb_top.phy_cmd[ch]), tb_top.phy_cs[ch], tb_top.phy_bank[ch],
                                        tb_top.phy_ma[ch]});
        while (regress_cmd_log[ch].size() > 0 && regress_cmd_log[ch][0].cycle < cycle - 4000) begin
          void'(regress_cmd_log[ch].pop_front());
        end
      end
    end
  end
end

// event counts for the summary
int regress_switches;
int regress_aborts;
int regress_sr_requests;
int regress_reg_count;
int regress_pauses;

function automatic longint regress_slack(int sp);
  return longint'(tim_bank[sp].rc) + longint'(tim_bank[sp].rfc_pb) + 16;
endfunction

// the bound that the design keeps in all-bank refresh mode
function automatic longint regress_slack_all_bank(int sp);
  return longint'(tim_bank[sp].rc) + longint'(tim_bank[sp].rfc_ab) + 16;
endfunction

// mode from plusargs or seed
task automatic regress_mode();
  if (!$value$plusargs("SP=%d", regress_sp)) regress_sp = $urandom_range(0, NUM_SP - 1);
  if (!$value$plusargs("BYTE=%d", regress_byte)) regress_byte = $urandom_range(0, 1);
  if (!$value$plusargs("RANKS=%d", regress_ranks)) regress_ranks = $urandom_range(1, 2);
  if (!$value$plusargs("PERBANK=%d", regress_per_bank)) regress_per_bank = $urandom_range(0, 1);
  if (regress_all_bank_only) regress_per_bank = 0;
  $display("regress mode: set point %0d, %s, %0d rank%s, %s refresh", regress_sp, regress_byte ? "byte mode" : "x16",
           regress_ranks, regress_ranks == 2 ? "s" : "", regress_per_bank ? "per-bank" : "all-bank");

  reg_write(REG_DEV, {19'd0, 5'd16, 5'd0, 1'(regress_per_bank), 1'(regress_byte), 1'(regress_ranks == 2)});
  dev_cfg.byte_mode = 1'(regress_byte);
  dev_cfg.ref_per_bank = 1'(regress_per_bank);
  if (regress_ranks == 2) begin
    // rank on address bit 15, so the traffic region spans both ranks
    reg_write(REG_CAPACITY, 32'h0000_1000);
    reg_write(REG_MAP1, {2'd0, 5'd16, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11});
    reg_write(REG_MAP2, {2'd0, 5'd22, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17});
    reg_write(REG_MAP3, {2'd0, 5'd28, 5'd27, 5'd26, 5'd25, 5'd24, 5'd23});
    reg_write(REG_MAP4, {7'd0, 5'd0, 5'd10, 5'd9, 5'd8, 5'd7});
  end
endtask

// written chunk inside its 4 KB page
function automatic logic [AXI_ADDR_W-1:0] regress_chunk_addr(int len);
  longint bytes;
  longint page;
  bytes = longint'(len + 1) * BEAT_BYTES;
  page = longint'($urandom % (REGRESS_SPAN / 4096)) * 4096;
  return REGRESS_BASE + AXI_ADDR_W'(page + ($urandom % (4096 - bytes + 1)) / CHUNK_BYTES * CHUNK_BYTES);
endfunction

// best of three lone reads
task automatic regress_unloaded();
  fly_tb_txn t;
  longint best;
  best = 100000;
  for (int n = 0; n < 3; n++) begin
    repeat (300) @(posedge clk);
    t = make(0, 0, REGRESS_BASE + AXI_ADDR_W'(n * 8192 + 2048), 1, 4, BURST_INCR, 15, 15);
    send(t);
    wait_txn(t);
    if (t.done && t.done_cycle - t.accept_cycle < best) best = t.done_cycle - t.accept_cycle;
  end
  hp_alone[active_sp] = best;
  $display("set point %0d: unloaded high-priority read of one chunk %0d cycles, bound %0d", active_sp, best,
           best + regress_slack(active_sp));
endtask

// 2 KB writes over the region
task automatic regress_prefill();
  for (longint a = 0; a < REGRESS_SPAN; a += 2048) begin
    send(make(int'((a / 2048) % NUM_PORTS), 1, REGRESS_BASE + AXI_ADDR_W'(a), 127));
  end
  wait_done();
endtask

// best-effort burst, some with errors
function automatic fly_tb_txn regress_be_txn();
  fly_tb_txn t;
  int kind;
  t = random_txn($urandom_range(NUM_PORTS - 1), $urandom_range(1), REGRESS_BASE, REGRESS_SPAN,
                 ($urandom_range(7) == 0) ? 127 : 15);
  t.qos = 4'($urandom_range(0, 7));
  if (!t.write) t.id = AXI_ID_W'($urandom_range(0, 11));
  if ($urandom_range(19) == 0) begin
    kind = $urandom_range(0, 4);
    case (kind)
      0: t.burst = BURST_FIXED;
      1: t.burst = 2'd3;
      2: t.size = $urandom_range(5, 7);
      3: begin
        t.burst = BURST_WRAP;
        t.len = 2;
      end
      default: t.addr += AXI_ADDR_W'(map_cfg.capacity_bytes);
    endcase
    if (t.write) t.fill(2);
  end
  return t;
endfunction

// pacing per port
// The probe port takes R at once, so the probes measure the controller alone.
function automatic void regress_pacing();
  int choices[4] = '{100, 80, 50, 20};
  regress_hp_port = $urandom_range(NUM_PORTS - 1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    rready_pct[p] = (p == regress_hp_port) ? 100 : choices[$urandom_range(3)];
    bready_pct[p] = choices[$urandom_range(3)];
    wvalid_pct[p] = choices[$urandom_range(3)];
  end
  regress_max_open = $urandom_range(8, 64);
endfunction

// best-effort stream
task automatic regress_be_stream(input int count);
  for (int n = 0; n < count; n++) begin
    while (regress_be_pause) @(posedge clk);
    send(regress_be_txn());
    while (sent - completed() >= regress_max_open) @(posedge clk);
  end
endtask

// SRX close enough to reach a probe
function automatic bit regress_near_srx(fly_tb_txn t, int sp);
  longint reach;
  reach = longint'(tim_bank[sp].xsr) + 8 * longint'(tim_bank[sp].pbr2pbr) + longint'(tim_bank[sp].rfc_ab) +
          longint'(tim_bank[sp].rfc_pb);
  for (int ch = 0; ch < NUM_CH; ch++) begin
    if (srx_cycle[ch] >= 0 && srx_cycle[ch] + reach >= t.accept_cycle && srx_cycle[ch] <= t.done_cycle) return 1;
  end
  return 0;
endfunction

// a switch window that overlaps the probe
function automatic bit regress_near_switch(fly_tb_txn t);
  foreach (switch_start[i]) begin
    if (switch_start[i] <= t.done_cycle && (switch_end[i] < 0 || switch_end[i] >= t.accept_cycle)) return 1;
  end
  return 0;
endfunction

// commands on the probe's channel that can stand between its arrival and its data
function automatic string regress_miss_cause(fly_tb_txn t, int sp, output string seen);
  dram_loc_t loc;
  longint rfc_ab;
  int refab_arrival;
  int refab_during;
  int refab_other;
  int refpb;
  int preab;
  int mr4;
  int pdx;
  int srx;
  int acts;
  int cas;
  string cause;
  loc = map_addr(t.addr);
  rfc_ab = longint'(tim_bank[sp].rfc_ab);
  refab_arrival = 0;
  refab_during = 0;
  refab_other = 0;
  refpb = 0;
  preab = 0;
  mr4 = 0;
  pdx = 0;
  srx = 0;
  acts = 0;
  cas = 0;
  seen = "";
  for (int i = 0; i < regress_cmd_log[loc.ch].size(); i++) begin
    regress_cmd_t c;
    bit own_rank;
    c = regress_cmd_log[loc.ch][i];
    if (c.cycle > t.done_cycle || c.cycle + rfc_ab <= t.accept_cycle) continue;
    own_rank = c.cs[loc.addr.rank];
    if (c.cycle < t.accept_cycle) begin
      if (c.code == CMD_REFAB && own_rank) refab_arrival++;
      if (c.code inside {CMD_REFAB, CMD_REFPB, CMD_PREAB, CMD_MRR, CMD_SRX}) begin
        seen = {seen, $sformatf(" %0d:%s/r%b", c.cycle - t.accept_cycle, c.code.name(), c.cs)};
      end
      continue;
    end
    case (c.code)
      CMD_ACT: if (own_rank) acts++;
      CMD_RD, CMD_WR, CMD_MWR: if (own_rank) cas++;
      CMD_REFAB: if (own_rank) refab_during++; else refab_other++;
      CMD_REFPB: if (own_rank) refpb++;
      CMD_PREAB: if (own_rank) preab++;
      CMD_MRR: if (own_rank && c.ma == MA_W'(4)) mr4++;
      CMD_PDX: if (own_rank) pdx++;
      CMD_SRX: if (own_rank) srx++;
      default: ;
    endcase
    if (!(c.code inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR, CMD_PRE})) begin
      seen = {seen, $sformatf(" +%0d:%s/r%b", c.cycle - t.accept_cycle, c.code.name(), c.cs)};
    end else if (own_rank && c.bank == loc.addr.bank) begin
      seen = {seen, $sformatf(" +%0d:%s/b%0d", c.cycle - t.accept_cycle, c.code.name(), c.bank)};
    end
  end
  seen = {seen, $sformatf(" (rank: %0d ACT, %0d CAS)", acts, cas)};

  cause = "";
  if (refab_arrival > 0) cause = {cause, "refab_at_arrival "};
  if (refab_arrival + refab_during > 1) cause = {cause, "refab_more_than_one "};
  else if (refab_during > 0) cause = {cause, "refab_after_arrival "};
  if (refab_other > 0) cause = {cause, "refab_other_rank "};
  if (refpb > 0) cause = {cause, "refpb "};
  if (preab > 0) cause = {cause, "preab "};
  if (mr4 > 0) cause = {cause, "mr4_mrr "};
  if (pdx > 0) cause = {cause, "pdx "};
  if (srx > 0) cause = {cause, "srx "};
  if (cause == "") cause = "no_refresh_or_mrr ";
  return cause.substr(0, cause.len() - 2);
endfunction

// high-priority reads, one at a time
task automatic regress_hp_stream();
  fly_tb_txn t;
  bit probe;
  int sp;
  int disturb_count;
  bit eligible;
  longint latency;
  longint bound;
  string cause;
  string seen;
  dram_loc_t loc;
  while (regress_running) begin
    repeat ($urandom_range(20, 200)) @(posedge clk);
    if (regress_hp_pause || !regress_running) continue;
    regress_hp_busy = 1;
    probe = $urandom_range(4) != 0;
    if (probe) begin
      t = make(regress_hp_port, 0, regress_chunk_addr(1), 1, 4, BURST_INCR, $urandom_range(12, 15), 15);
    end else begin
      t = random_txn(regress_hp_port, 0, REGRESS_BASE, REGRESS_SPAN, 31);
      t.id = AXI_ID_W'($urandom_range(12, 15));
      t.qos = 4'd15;
      t.lock = 0;
      if ($urandom_range(9) == 0) t.burst = BURST_FIXED;
    end
    sp = active_sp;
    disturb_count = regress_disturb_count;
    eligible = !regress_disturbed;
    send(t);
    wait_txn(t, 40000);
    regress_hp_busy = 0;
    if (!probe || !t.done) continue;

    // the specification leaves out switches and self-refresh exits
    if (regress_near_switch(t) || sp != active_sp) begin
      hp_excluded_switch++;
      continue;
    end
    if (!eligible || regress_disturb_count != disturb_count || regress_near_srx(t, sp)) begin
      hp_excluded_sr++;
      continue;
    end

    latency = t.done_cycle - t.accept_cycle;
    bound = hp_alone[sp] + (regress_refab_bound ? regress_slack_all_bank(sp) : regress_slack(sp));
    hp_probes[sp]++;
    if (latency > hp_worst[sp]) hp_worst[sp] = latency;
    if (latency > bound) begin
      hp_misses++;
      loc = map_addr(t.addr);
      cause = regress_miss_cause(t, sp, seen);
      hp_miss_log.push_back($sformatf({"%s accepted at %0d: %0d cycles at set point %0d, bound %0d, ch%0d rank %0d ",
                                       "bank %0d, cause %s, commands%s"}, t.describe(), t.accept_cycle, latency, sp,
                                      bound, loc.ch, loc.addr.rank, loc.addr.bank, cause, seen));
    end
  end
endtask

// legal values under traffic
// QOS_THR stays at 8 or more, above every best-effort QoS.
function automatic logic [31:0] regress_reg_value(logic [APB_ADDR_W-1:0] addr);
  int wr_hi;
  case (addr)
    REG_SCHED0: begin
      wr_hi = $urandom_range(2, 15);
      return {3'd0, 5'($urandom_range(1, wr_hi - 1)), 3'd0, 5'(wr_hi), 6'd0, 10'($urandom_range(32, 1023))};
    end
    REG_SCHED1: return {12'd0, 4'($urandom_range(8, 15)), 6'd0, 10'($urandom_range(0, 1023))};
    REG_REF: begin
      return {16'($urandom_range(3) == 0 ? 0 : $urandom_range(4, 32)), 8'd0, 4'($urandom_range(0, 6)),
              4'($urandom_range(1, 8))};
    end
    REG_PWR: begin
      return {16'($urandom_range(3) == 0 ? $urandom_range(4, 32) : 0), 6'd0,
              10'($urandom_range(1) == 0 ? 0 : $urandom_range(8, 200))};
    end
    default: return 32'($urandom_range(0, 31));
  endcase
endfunction

// register writes under traffic
task automatic regress_reg_writes();
  logic [APB_ADDR_W-1:0] allowed[$] = '{REG_SCHED0, REG_SCHED1, REG_REF, REG_PWR, REG_IRQ_ENABLE};
  logic [TBANK_WORDS-1:0][31:0] words;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] value;
  int sp;
  int w;
  repeat ($urandom_range(1, 4)) begin
    case ($urandom_range(0, 3))
      0, 1: begin
        addr = allowed[$urandom_range(0, allowed.size() - 1)];
        value = regress_reg_value(addr);
        reg_write(addr, value);
        reg_check(addr, value);
      end
      2: begin
        w = $urandom_range(0, TBANK_WORDS - 1);
        words = tbank_words(tim_bank[active_sp]);
        reg_write_expect(REG_TBANK0 + APB_ADDR_W'(active_sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), ~words[w], 1);
        reg_check(REG_TBANK0 + APB_ADDR_W'(active_sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), words[w]);
      end
      default: begin
        sp = (active_sp + $urandom_range(1, NUM_SP - 1)) % NUM_SP;
        w = $urandom_range(0, TBANK_WORDS - 1);
        words = tbank_words(tim_bank[sp]);
        reg_write_expect(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), 32'h0101_0101, 1);
        reg_check(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), words[w]);
      end
    endcase
    regress_reg_count++;
  end
endtask

// switch to another set point
// A rank in self-refresh makes the script abort.
task automatic regress_switch();
  longint rsp_cycle;
  longint limit;
  bit abort;
  int sp;
  int window;
  sp = (active_sp + $urandom_range(1, NUM_SP - 1)) % NUM_SP;

  regress_switching = 1;
  switch_start.push_back(cycle);
  switch_end.push_back(-1);
  window = switch_start.size() - 1;
  if ($urandom_range(1)) reg_write(REG_SEQ_CTRL, {28'd0, 2'(sp), 2'b10});
  else fc_request(sp);
  fc_wait(abort, rsp_cycle);
  if (!abort) active_sp = sp;
  regress_switches++;
  if (abort) regress_aborts++;

  // The blackout ends at the first traffic command after RELEASE. Without a PHY handshake (an abort before
  // it) RELEASE cannot be seen, so the first traffic command from the response on is taken.
  limit = cycle + 4000;
  if (regress_handshake_cycle > switch_start[window]) begin
    while (regress_traffic_after_handshake < 0 && cycle < limit) @(posedge clk);
    switch_end[window] = regress_traffic_after_handshake > rsp_cycle ? regress_traffic_after_handshake : rsp_cycle;
  end else begin
    while (regress_last_traffic < rsp_cycle && cycle < limit) @(posedge clk);
    switch_end[window] = regress_last_traffic >= rsp_cycle ? regress_last_traffic : cycle;
  end
  $display("%0d: switch to set point %0d requested at %0d, answered at %0d%s, window closed at %0d", cycle, sp,
           switch_start[window], rsp_cycle, abort ? " with abort" : "", switch_end[window]);
  check_active_sp(active_sp);
  if (hp_alone[active_sp] == 0) tb_error($sformatf("set point %0d has no unloaded latency", active_sp));
  regress_switching = 0;
endtask

// self-refresh by request
// Probes wait, because a rank held in self-refresh stops their reads.
task automatic regress_self_refresh();
  logic [31:0] mask;
  regress_hp_pause = 1;
  while (regress_hp_busy) @(posedge clk);
  regress_disturbed = 1;
  regress_disturb_count++;
  mask = (regress_ranks == 2) ? 32'($urandom_range(1, 3)) : 32'h1;
  reg_write(REG_PWR_CTRL, mask);
  repeat ($urandom_range(200, 2000)) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h0);
  regress_sr_requests++;
  repeat (1000) @(posedge clk);
  regress_disturb_count++;
  regress_disturbed = 0;
  regress_hp_pause = 0;
endtask

// events, one at a time
task automatic regress_events(input bit with_events);
  while (regress_running) begin
    repeat ($urandom_range(300, 1500)) @(posedge clk);
    if (!regress_running) break;
    case (with_events ? $urandom_range(0, 9) : 9)
      0, 1: regress_switch();
      2: regress_self_refresh();
      3, 4: regress_reg_writes();
      5: begin
        // idle gap for power-down and idle self-refresh
        regress_be_pause = 1;
        regress_pauses++;
        repeat ($urandom_range(200, 2000)) @(posedge clk);
        regress_be_pause = 0;
      end
      default: begin
        // a probe in flight keeps its port's R pacing
        regress_hp_pause = 1;
        while (regress_hp_busy) @(posedge clk);
        regress_pacing();
        regress_hp_pause = 0;
      end
    endcase
  end
endtask

// the random regression
task automatic test_regress();
  int count;
  int events;
  int order[$];
  int mr4_interval;
  if (!$value$plusargs("COUNT=%d", count)) count = 2000;
  if (!$value$plusargs("EVENTS=%d", events)) events = 1;
  if (!$test$plusargs("WATCHDOG")) watchdog_cycles = 200 * longint'(count) + 400000;
  regress_hp_bound = $test$plusargs("HP_BOUND") || (regress_all_bank_only && !regress_refab_bound);
  regress_mode();
  bring_up(0);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  reg_write(REG_CTRL, 32'h1);
  regress_prefill();

  // unloaded latency per set point, home last
  for (int sp = 0; sp < NUM_SP; sp++) if (sp != regress_sp) order.push_back(sp);
  order.push_back(regress_sp);
  foreach (order[i]) begin
    longint duration;
    bit abort;
    if (order[i] != active_sp) begin
      switch_to(order[i], duration, abort);
      if (abort) tb_error($sformatf("idle switch to set point %0d aborted", order[i]));
    end
    regress_unloaded();
  end
  check_active_sp(regress_sp);

  // mr4 polling on
  if (!$value$plusargs("MR4=%d", mr4_interval)) mr4_interval = 8;
  reg_write(REG_REF, {16'(mr4_interval), 16'h0028});
  regress_pacing();
  regress_cmd_log_on = 1;
  regress_running = 1;
  fork
    regress_hp_stream();
    regress_events(1'(events));
  join_none
  regress_be_stream(count);
  regress_running = 0;
  regress_be_pause = 0;
  while (regress_disturbed || regress_switching || regress_hp_busy) @(posedge clk);
  wait_done(40000);
  reg_write(REG_PWR_CTRL, 32'h0);

  // end state
  begin
    logic [31:0] status;
    reg_read(REG_STATUS, status);
    if (status[3]) tb_error($sformatf("sequencer halted: STATUS %h", status));
    if (int'(status[1:0]) != active_sp) begin
      tb_error($sformatf("STATUS.ACTIVE_SP %0d, expected %0d", status[1:0], active_sp));
    end
    reg_read(REG_IRQ_STATUS, status);
    if (status[IRQ_SEQ_FAULT]) tb_error("SEQ_FAULT raised");
    if (status[IRQ_FC_ABORT] && regress_aborts == 0) tb_error("FC_ABORT raised with no aborted switch");
  end
  $display("regress: %0d transactions, %0d switches (%0d aborted), %0d self-refresh requests", completed(),
           regress_switches, regress_aborts, regress_sr_requests);
  $display("regress: %0d register writes, %0d idle gaps, %0d bytes checked", regress_reg_count, regress_pauses,
           ref_model.bytes_checked);
  $display("regress: %0d high-priority probes left out for a switch, %0d for a self-refresh", hp_excluded_switch,
           hp_excluded_sr);
  if (ref_model.bytes_checked == 0) tb_error("no read byte was checked");

  // high-priority bound per set point, checked with +HP_BOUND
  for (int sp = 0; sp < NUM_SP; sp++) begin
    string name;
    if (hp_probes[sp] == 0) continue;
    $display("set point %0d: %0d probes, worst %0d cycles", sp, hp_probes[sp], hp_worst[sp]);
    name = $sformatf("regress_hp_latency_sp%0d%s", sp, regress_per_bank ? "" : "_all_bank");
    if (regress_per_bank || regress_hp_bound) begin
      figure(name, hp_worst[sp], hp_alone[sp] + regress_slack(sp));
    end else begin
      $display("FIGURE %s %0d %0d %s", name, hp_worst[sp], hp_alone[sp] + regress_slack(sp),
               hp_worst[sp] <= hp_alone[sp] + regress_slack(sp) ? "PASS" : "FAIL");
    end

    // the all-bank bound of the design, deciding in regress_hp_all_bank_refab
    if (!regress_per_bank) begin
      longint bound;
      name = $sformatf("regress_hp_latency_sp%0d_all_bank_refab", sp);
      bound = hp_alone[sp] + regress_slack_all_bank(sp);
      if (regress_refab_bound) begin
        figure(name, hp_worst[sp], bound);
      end else begin
        $display("FIGURE %s %0d %0d %s", name, hp_worst[sp], bound, hp_worst[sp] <= bound ? "PASS" : "FAIL");
      end
    end
  end
  foreach (hp_miss_log[i]) $display("high-priority bound missed: %s", hp_miss_log[i]);
endtask

// back-to-back 2 KB writes with mr4 polling
task automatic test_regress_write_stream();
  int mr4_interval;
  int refreshes[NUM_CH];
  longint start;
  if (!$value$plusargs("MR4=%d", mr4_interval)) mr4_interval = 8;
  regress_mode();
  bring_up(0);
  reg_write(REG_REF, {16'(mr4_interval), 16'h0028});
  reg_write(REG_CTRL, 32'h1);
  for (int ch = 0; ch < NUM_CH; ch++) refreshes[ch] = cmd_count[ch][CMD_REFAB] + cmd_count[ch][CMD_REFPB];
  start = cycle;
  regress_prefill();
  for (int ch = 0; ch < NUM_CH; ch++) begin
    refreshes[ch] = cmd_count[ch][CMD_REFAB] + cmd_count[ch][CMD_REFPB] - refreshes[ch];
    $display("ch%0d: %0d refresh commands in %0d cycles of writes", ch, refreshes[ch], cycle - start);
  end
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, REGRESS_BASE + AXI_ADDR_W'(p * 2048), 127));
  wait_done();
endtask

// data-bus use on a stream of 2 KB sequential reads

bit     stream_on;
longint stream_first[NUM_CH];
longint stream_last[NUM_CH];
longint stream_data[NUM_CH][$];
longint stream_ref_start[NUM_CH][$];
longint stream_ref_end[NUM_CH][$];

always @(posedge clk) begin
  if (stream_on && rst_n) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (tb_top.phy_rddata_valid[ch]) begin
        if (stream_first[ch] < 0) stream_first[ch] = cycle;
        stream_last[ch] = cycle;
        stream_data[ch].push_back(cycle);
      end
      if (tb_top.phy_cmd_valid[ch] && tb_top.phy_cmd[ch] inside {CMD_REFAB, CMD_REFPB}) begin
        stream_ref_start[ch].push_back(cycle);
        stream_ref_end[ch].push_back(cycle + longint'(tb_top.phy_cmd[ch] == CMD_REFAB ? tim_bank[active_sp].rfc_ab :
                                                                                         tim_bank[active_sp].rfc_pb));
      end
    end
  end
end

function automatic string stream_pct(longint busy, longint span);
  return $sformatf("%0d.%0d", busy * 100 / span, (busy * 1000 / span) % 10);
endfunction

task automatic stream_figure(input string name, input longint busy, input longint span);
  bit pass;
  pass = span > 0 && busy * 100 >= 85 * span;
  $display("FIGURE %s %0d 85 %s", name, span > 0 ? busy * 100 / span : 0, pass ? "PASS" : "FAIL");
  if (!pass) tb_error($sformatf("%s: %0d data cycles in %0d, below 85 %%", name, busy, span));
endtask

task automatic test_bandwidth_stream();
  int reads_per_port;
  logic [AXI_ADDR_W-1:0] base[NUM_PORTS];
  longint busy_all;
  longint span_all;
  longint busy_in_all;
  longint span_in_all;
  logic [31:0] q_status;
  if (!$value$plusargs("READS=%d", reads_per_port)) reads_per_port = 64;
  if (!$test$plusargs("WATCHDOG")) watchdog_cycles = 4000 * longint'(reads_per_port) + 100000;
  bring_up();
  set_pacing(100, 100, 100);

  // region per port, two banks and 32 rows apart
  for (int p = 0; p < NUM_PORTS; p++) base[p] = 34'h0100_0000 + AXI_ADDR_W'(p) * 34'h0010_2000;
  for (int n = 0; n < reads_per_port; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) send(make(p, 1, base[p] + AXI_ADDR_W'(n * 2048), 127, 4, BURST_INCR, n % 4));
  end
  wait_done(200000);

  // writes drain first, so no write turn falls in the window
  do begin
    repeat (200) @(posedge clk);
    reg_read(REG_Q_STATUS, q_status);
  end while (q_status != 0);

  for (int ch = 0; ch < NUM_CH; ch++) begin
    stream_first[ch] = -1;
    stream_last[ch] = -1;
    stream_data[ch].delete();
    stream_ref_start[ch].delete();
    stream_ref_end[ch].delete();
  end
  stream_on = 1;
  for (int n = 0; n < reads_per_port; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, base[p] + AXI_ADDR_W'(n * 2048), 127, 4, BURST_INCR, n % 4));
  end
  wait_done(200000);
  stream_on = 0;

  busy_all = 0;
  span_all = 0;
  busy_in_all = 0;
  span_in_all = 0;
  for (int ch = 0; ch < NUM_CH; ch++) begin
    bit blocked[longint];
    longint span_in;
    longint busy_in;
    longint span;
    longint busy;
    int refreshes;
    if (stream_first[ch] < 0) begin
      tb_error($sformatf("ch%0d: no read data in the stream", ch));
      continue;
    end

    // refresh cycles inside the window
    refreshes = 0;
    foreach (stream_ref_start[ch][i]) begin
      if (stream_ref_start[ch][i] > stream_last[ch] || stream_ref_end[ch][i] <= stream_first[ch]) continue;
      refreshes++;
      for (longint c = stream_ref_start[ch][i]; c < stream_ref_end[ch][i]; c++) begin
        if (c >= stream_first[ch] && c <= stream_last[ch]) blocked[c] = 1;
      end
    end
    span_in = stream_last[ch] - stream_first[ch] + 1;
    busy_in = stream_data[ch].size();
    span = span_in - blocked.num();
    busy = 0;
    foreach (stream_data[ch][i]) if (!blocked.exists(stream_data[ch][i])) busy++;
    $display("ch%0d: window %0d to %0d, %0d cycles, %0d refreshes covering %0d, %0d data cycles (%0d outside refresh)",
             ch, stream_first[ch], stream_last[ch], span_in, refreshes, blocked.num(), busy_in, busy);
    $display("ch%0d: data-bus use %s %% with refresh taken out, %s %% with it left in", ch, stream_pct(busy, span),
             stream_pct(busy_in, span_in));
    stream_figure($sformatf("data_bus_stream_ch%0d_pct", ch), busy, span);
    $display("FIGURE data_bus_stream_ch%0d_refresh_in_pct %0d 85 %s", ch, busy_in * 100 / span_in,
             busy_in * 100 >= 85 * span_in ? "PASS" : "FAIL");
    busy_all += busy;
    span_all += span;
    busy_in_all += busy_in;
    span_in_all += span_in;
  end
  if (span_all > 0) begin
    stream_figure("data_bus_stream_pct", busy_all, span_all);
    $display("FIGURE data_bus_stream_refresh_in_pct %0d 85 %s", busy_in_all * 100 / span_in_all,
             busy_in_all * 100 >= 85 * span_in_all ? "PASS" : "FAIL");
  end
endtask

task automatic run_test_regress(input string name, output bit found);
  found = 1'b1;
  case (name)
    "regress": test_regress();
    "regress_hp_all_bank": begin
      regress_all_bank_only = 1;
      test_regress();
    end
    "regress_hp_all_bank_refab": begin
      regress_all_bank_only = 1;
      regress_refab_bound = 1;
      test_regress();
    end
    "regress_write_stream": test_regress_write_stream();
    "bandwidth_stream": test_bandwidth_stream();
    default: found = 1'b0;
  endcase
endtask
