// review findings

function automatic bit accepted(fly_tb_txn t);
  return t.accept_cycle > 0;
endfunction

// Best-effort reads on one port until it holds count of them, each of two chunks in a bank and row of its own.
// Four beats each, so that the two beats of the R output stage never hold a read's last beat and every read keeps
// its AR entry while R is held.
task automatic fill_port_reads(input int port, input int count, input logic [AXI_ADDR_W-1:0] base,
                               output fly_tb_txn reads[$]);
  longint limit;
  reads.delete();
  for (int n = 0; n < count; n++) begin
    fly_tb_txn t;
    t = make(port, 0, base + AXI_ADDR_W'(n * 4096 + (n % 4) * 64), 3, 4, BURST_INCR, n % 12, 0);
    reads.push_back(t);
    send(t);
  end
  limit = cycle + 3000;
  while (cycle < limit) begin
    bit all;
    all = 1;
    foreach (reads[i]) if (!accepted(reads[i])) all = 0;
    if (all) break;
    @(posedge clk);
  end
  foreach (reads[i]) begin
    if (!accepted(reads[i])) tb_error($sformatf("read %0d of %0d not accepted with R held: %s", i + 1, count,
                                                reads[i].describe()));
  end
endtask

// 32 best-effort reads outstanding on a port with R held back: a 33rd waits, four high-priority reads do not, a
// fifth does, and a high-priority read taken on a full port completes within its bound once R runs
task automatic test_ar_outstanding_hp();
  fly_tb_txn reads[$];
  fly_tb_txn extra;
  fly_tb_txn hp[AR_HP_RSV+1];
  longint unloaded;
  longint latency;
  longint limit;
  hp_setup();
  hp_unloaded(1, unloaded);

  // the 33rd best-effort read waits while R is held
  rready_pct[0] = 0;
  fill_port_reads(0, AR_DEPTH, HP_BASE, reads);
  extra = make(0, 0, HP_BASE + 34'h40, 3, 4, BURST_INCR, 3, 0);
  send(extra);
  repeat (400) @(posedge clk);
  if (accepted(extra)) tb_error($sformatf("best-effort read %0d accepted with %0d outstanding on its port",
                                          AR_DEPTH + 1, AR_DEPTH));
  rready_pct[0] = 100;
  wait_done();

  // four high-priority reads are taken on top, and a fifth waits
  rready_pct[0] = 0;
  fill_port_reads(0, AR_DEPTH, HP_BASE + 34'h800, reads);
  for (int k = 0; k <= AR_HP_RSV; k++) begin
    hp[k] = make(0, 0, HP_BASE + AXI_ADDR_W'(k * 4096 + 'h2c0), 1, 4, BURST_INCR, 12 + k % 4, 15);
    send(hp[k]);
  end
  repeat (200) @(posedge clk);
  for (int k = 0; k < AR_HP_RSV; k++) begin
    if (!accepted(hp[k])) begin
      tb_error($sformatf("high-priority read %0d not accepted with %0d best-effort reads outstanding", k + 1,
                         AR_DEPTH));
    end
  end
  if (accepted(hp[AR_HP_RSV])) tb_error($sformatf("high-priority read %0d accepted with %0d reads outstanding",
                                                  AR_HP_RSV + 1, AR_DEPTH + AR_HP_RSV));
  rready_pct[0] = 100;
  wait_done();

  // a high-priority read on a full port, with R released at its handshake
  rready_pct[0] = 0;
  fill_port_reads(0, AR_DEPTH, HP_BASE + 34'h1000, reads);
  repeat (200) @(posedge clk);
  hp[0] = make(0, 0, HP_BASE + 34'h7ac0, 1, 4, BURST_INCR, 15, 15);
  send(hp[0]);
  limit = cycle + 40;
  while (!accepted(hp[0]) && cycle < limit) @(posedge clk);
  rready_pct[0] = 100;
  if (!accepted(hp[0])) tb_error($sformatf("high-priority read not accepted with %0d best-effort reads outstanding",
                                           AR_DEPTH));
  wait_done();
  latency = hp[0].done ? hp[0].done_cycle - hp[0].accept_cycle : 100000;
  figure("ar_outstanding_hp_latency", latency, unloaded + regress_slack(0));
endtask

// script words that a script may not issue
task automatic test_seq_illegal_cas();
  logic [31:0] status;
  logic [31:0] words[$];
  cmd_e        kinds[4];
  int          counts[NUM_CH][16];
  int          base;

  // two ranks, so that an MRR to both is not cut down to rank 0
  reg_write(REG_DEV, 32'h0000_1001);
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  prefill(34'h0020_0000, 4096);

  // one script per word at 0x200 + 16k, and an empty script at 0x240
  kinds = '{CMD_RD, CMD_WR, CMD_MWR, CMD_MRR};
  reg_write(REG_CTRL, 32'h2);
  for (int k = 0; k < 4; k++) begin
    logic [31:0] bad;
    bad = {4'(OP_CMD), 4'(kinds[k]), 2'b11, kinds[k] == CMD_MRR ? 2'b11 : 2'b01, 2'(SWAP_NONE), 3'd0,
           6'(kinds[k] == CMD_MRR ? 5 : 0), 1'b0, 8'd0};
    words = '{uc_word(OP_QUIESCE), uc_cmd(CMD_PREAB), bad, uc_word(OP_RELEASE), uc_word(OP_END)};
    reg_write(REG_UC_ADDR, 32'h200 + 32'(16 * k));
    foreach (words[i]) reg_write(REG_UC_DATA, words[i]);
  end
  reg_write(REG_UC_ADDR, 32'h240);
  reg_write(REG_UC_DATA, uc_word(OP_END));
  reg_write(REG_CTRL, 32'h1);

  for (int k = 0; k < 4; k++) begin
    base = 'h200 + 16 * k;
    counts = cmd_count;
    reg_write(REG_SEQ_START, 32'(base));
    reg_write(REG_SEQ_CTRL, 32'h1);
    repeat (300) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (!status[3]) tb_error($sformatf("%s to rank mask %0d: sequencer not halted", kinds[k].name(),
                                       kinds[k] == CMD_MRR ? 3 : 1));
    if (status[4]) tb_error($sformatf("%s: buses kept after a fault with no swap mark", kinds[k].name()));
    irq_expect(IRQ_SEQ_FAULT, 1);
    irq_consistent();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (cmd_count[ch][kinds[k]] != counts[ch][kinds[k]]) begin
        tb_error($sformatf("ch%0d: the illegal %s reached the PHY", ch, kinds[k].name()));
      end
      if (cmd_count[ch][CMD_PREAB] == counts[ch][CMD_PREAB]) begin
        tb_error($sformatf("ch%0d: the PREab ahead of the illegal %s did not issue", ch, kinds[k].name()));
      end
    end

    // traffic runs after the fault, and a software start runs again
    for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, 34'h0020_0000 + AXI_ADDR_W'(p * 512 + k * 64), 1));
    wait_done(3000);
    reg_write(REG_SEQ_START, 32'h240);
    reg_write(REG_SEQ_CTRL, 32'h1);
    wait_seq_idle(2000);
    irq_expect(IRQ_SEQ_FAULT, 0);
  end

  // the MRR script as a switch to set point 1: the fault releases the buses, and the switch is answered with abort
  // and fault at the origin
  begin
    longint rsp_cycle;
    longint duration;
    bit abort;
    reg_write(REG_SEQ_ENTRY01, {6'd0, 10'h230, 6'd0, 10'(entry_fc[0])});
    fc_request(1);
    fc_wait(abort, rsp_cycle, 2000);
    if (rsp_cycle >= 0 && (!abort || !fc_last_fault)) begin
      tb_error($sformatf("switch with an illegal MRR answered with abort %0d fault %0d", abort, fc_last_fault));
    end
    reg_read(REG_STATUS, status);
    if (!status[3] || status[4] || status[1:0] != 2'd0) begin
      tb_error($sformatf("STATUS %h after a switch script faulted before its swap mark", status));
    end
    irq_expect(IRQ_SEQ_FAULT, 1);
    irq_expect(IRQ_FC_ABORT, 1);
    irq_expect(IRQ_FC_DONE, 0);
    check_active_sp(0);
    reg_write(REG_SEQ_ENTRY01, {6'd0, 10'(entry_fc[1]), 6'd0, 10'(entry_fc[0])});
    switch_to(1, duration, abort);
    if (abort) tb_error("switch after the faulted switch aborted");
    check_active_sp(1);
    switch_to(0, duration, abort);
    check_active_sp(0);
    for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, 34'h0020_0000 + AXI_ADDR_W'(p * 512), 1));
    wait_done(3000);
  end
endtask

// count of one command on both channels
function automatic int cmds_of(cmd_e kind);
  return cmd_count[0][kind] + cmd_count[1][kind];
endfunction

// reset with the responses and requests of the old run dropped
task automatic reset_now();
  bg_run = 0;
  rst_n <= 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    ar_req[p].delete();
    aw_req[p].delete();
  end

  // the models drop their state only once the bus-functional models see the reset, so that a beat taken at
  // the edge before it is still counted
  repeat (8) @(posedge clk);
  ref_model.reset();
  sent = 0;
  ref_model.reads_done = 0;
  ref_model.writes_done = 0;
  map_cfg_reset();
  for (int sp = 0; sp < NUM_SP; sp++) tim_bank[sp] = profile(0);
  active_sp = 0;
  rst_n <= 1;
  @(posedge clk);
  fc_rsp_abort_q.delete();
  fc_rsp_fault_q.delete();
  fc_rsp_cycle_q.delete();
  for (int ch = 0; ch < NUM_CH; ch++) first_traffic_after[ch] = -1;
endtask

typedef enum int {
  RST_QUIESCE,
  RST_BEFORE_SWAP,
  RST_AFTER_SWAP,
  RST_PHY_WAIT,
  RST_PHY_OPEN,
  RST_PHY_DONE,
  RST_PHYUPD_ACK,
  RST_PHYUPD_PENDING
} reset_stage_e;

// a switch to set point 1 under traffic, stopped by a reset at the given stage
task automatic reset_at_stage(input reset_stage_e stage);
  longint limit;
  longint duration;
  longint ack_cycle;
  longint latch_cycle;
  int mrw_seen;
  int preab_seen;
  bit abort;
  bit hit;
  logic [31:0] status;
  bring_up();
  prefill(34'h0020_0000, 16384);
  background(34'h0020_0000, 16384, 48);
  repeat (300) @(posedge clk);

  if (stage == RST_PHYUPD_ACK) begin
    phy_knobs.phyupd_cycles = 16'd400;
    phy_knobs.phyupd_request = 1;
    limit = cycle + 5000;
    while (phy_phyupd_ack !== 1'b1 && cycle < limit) @(posedge clk);
    hit = phy_phyupd_ack === 1'b1;
    repeat (10) @(posedge clk);
  end else begin
    if (stage == RST_PHY_WAIT) phy_knobs.init_no_answer = 1;
    preab_seen = cmds_of(CMD_PREAB);
    mrw_seen = cmds_of(CMD_MRW);
    fc_request(1);
    limit = cycle + 5000;
    hit = 0;
    case (stage)
      RST_QUIESCE: begin
        // traffic has stopped and the script's first command, its PREab, has not issued yet
        while ((cycle - last_traffic_cycle < 4 || cycle - fc_req_cycle < 6) && cmds_of(CMD_PREAB) == preab_seen &&
               cycle < limit) begin
          @(posedge clk);
        end
        hit = cmds_of(CMD_PREAB) == preab_seen && phy_init_start !== 1'b1;
      end
      RST_BEFORE_SWAP: begin
        while (cmds_of(CMD_MRW) < mrw_seen + 6 && cycle < limit) @(posedge clk);
        hit = cmds_of(CMD_MRW) >= mrw_seen + 6 && phy_init_start !== 1'b1;
      end
      RST_AFTER_SWAP: begin
        // the swap-marked MR13 is the script's last MRW before its phy handshake
        while (cmds_of(CMD_MRW) < mrw_seen + 18 && cycle < limit) @(posedge clk);
        hit = cmds_of(CMD_MRW) >= mrw_seen + 18 && phy_init_start !== 1'b1;
      end
      RST_PHY_WAIT: begin
        while (phy_init_start !== 1'b1 && cycle < limit) @(posedge clk);
        repeat (5) @(posedge clk);
        hit = phy_init_start === 1'b1 && phy_init_complete === 1'b1;
      end
      RST_PHY_OPEN: begin
        while (phy_init_complete !== 1'b0 && cycle < limit) @(posedge clk);
        repeat (5) @(posedge clk);
        hit = phy_init_start === 1'b1 && phy_init_complete === 1'b0;
      end
      RST_PHY_DONE: begin
        while (phy_init_complete !== 1'b0 && cycle < limit) @(posedge clk);
        while (phy_init_complete !== 1'b1 && cycle < limit) @(posedge clk);
        hit = phy_init_start === 1'b1 && phy_init_complete === 1'b1;
      end
      RST_PHYUPD_PENDING: begin
        // a phy update that rises during the switch waits for it, and is still pending at the reset
        while (phy_init_start !== 1'b1 && cycle < limit) @(posedge clk);
        phy_knobs.phyupd_request = 1;
        repeat (4) @(posedge clk);
        hit = phy_phyupd_req === 1'b1 && phy_phyupd_ack !== 1'b1;
      end
      default: ;
    endcase
  end
  if (!hit) tb_error($sformatf("reset stage %s not reached", stage.name()));
  $display("%0d: reset at stage %s, phy_init_start %b phy_init_complete %b phy_phyupd_req %b phy_clock_sp %0d",
           cycle, stage.name(), phy_init_start, phy_init_complete, phy_phyupd_req, clock_sp);
  reset_now();
  phy_knobs.init_no_answer = 0;
  phy_knobs.phyupd_request = 0;

  // the phy keeps a change it completed and never takes one withdrawn before it answered
  if (stage == RST_PHY_DONE && clock_sp != 1) begin
    tb_error($sformatf("phy at set point %0d after a reset that followed its completed change", clock_sp));
  end
  if (stage == RST_PHY_WAIT && (clock_sp != 0 || phy_init_complete !== 1'b1)) begin
    tb_error("phy took a frequency change withdrawn by the reset before it answered");
  end

  // a phy update that was high across the reset waits for the first software start
  if (stage inside {RST_PHYUPD_ACK, RST_PHYUPD_PENDING}) begin
    if (phy_phyupd_req !== 1'b1) tb_error("phy update request not kept across the reset");
    ack_cycle = -1;
    latch_cycle = -1;
    fork
      begin
        longint stop;
        int mpc_base;
        stop = cycle + 60000;
        mpc_base = cmds_of(CMD_MPC);
        while (phy_phyupd_ack !== 1'b1 && cycle < stop) begin
          @(posedge clk);
          if (latch_cycle < 0 && cmds_of(CMD_MPC) >= mpc_base + 2 * NUM_CH) latch_cycle = cycle;
        end
        if (phy_phyupd_ack === 1'b1) ack_cycle = cycle;
      end
    join_none
  end

  // the initialization script brings the phy to set point 0 from wherever the reset left it
  bring_up();
  check_active_sp(0);
  if (stage inside {RST_PHYUPD_ACK, RST_PHYUPD_PENDING}) begin
    limit = cycle + 5000;
    while (ack_cycle < 0 && cycle < limit) @(posedge clk);
    if (ack_cycle < 0) tb_error("phy update request from before the reset never acknowledged");
    else if (latch_cycle < 0 || ack_cycle < latch_cycle) begin
      tb_error($sformatf("phy update acknowledged at %0d, before the initialization script ended (ZQ latch at %0d)",
                         ack_cycle, latch_cycle));
    end
    limit = cycle + 5000;
    while (phy_phyupd_req === 1'b1 && cycle < limit) @(posedge clk);
    if (phy_phyupd_req === 1'b1) tb_error("phy update not completed after the reset");
    phy_knobs.phyupd_cycles = 16'd16;
  end

  // a switch each way and random traffic against the reset device models
  prefill(34'h0020_0000, 16384);
  background(34'h0020_0000, 16384, 48);
  repeat (300) @(posedge clk);
  switch_to(1, duration, abort);
  if (abort) tb_error($sformatf("switch after a reset at stage %s aborted", stage.name()));
  check_active_sp(1);
  repeat (500) @(posedge clk);
  switch_to(0, duration, abort);
  if (abort) tb_error($sformatf("switch back after a reset at stage %s aborted", stage.name()));
  repeat (500) @(posedge clk);
  background_stop();
  check_active_sp(0);
  reg_read(REG_STATUS, status);
  if (status[3]) tb_error("sequencer halted after the reset");
  if (ref_model.bytes_checked == 0) tb_error("no read byte was checked");
endtask

// refresh rules, with MR4 polling every 64 cycles and every die at code 6, so that the device model checks the
// derated timing throughout
task automatic hot_setup(input bit two_ranks, input int refi, input int refi_pb, input int mr4_units = 4);
  reg_write(REG_DEV, {19'd0, 5'd16, 5'd0, 1'(force_per_bank), 1'b0, two_ranks});
  dev_cfg.ref_per_bank = 1'(force_per_bank);
  bring_up(0);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  tim_bank[0].refi = 16'(refi);
  tim_bank[0].refi_pb = 16'(refi_pb);
  reg_write(REG_TBANK0 + 12'h20, {tim_bank[0].refi_pb, tim_bank[0].refi});
  reg_write(REG_REF, {16'(mr4_units), 16'h0028});
  mr4_code = {NUM_RANKS * 2{8'h06}};
  reg_write(REG_CTRL, 32'h1);
endtask

// readiness threshold T of the dispatch rule for the refresh mode, with the interval at x0.25 for MR4 code 6
function automatic int dispatch_threshold(bit per_bank, int postpone_max, int pullin_max);
  int window;
  int interval;
  int expiries;
  int threshold;
  window = (tim_bank[0].rfc_ab > tim_bank[0].xsr ? int'(tim_bank[0].rfc_ab) : int'(tim_bank[0].xsr)) + 128;
  interval = (per_bank ? int'(tim_bank[0].refi_pb) : int'(tim_bank[0].refi)) / 4;
  expiries = 9;
  for (int k = 8; k >= 1; k--) if (k * interval >= window) expiries = k;
  threshold = postpone_max - 1 - expiries;
  return threshold < -pullin_max ? -pullin_max : threshold;
endfunction

// A switch requested while a rank is one unit below its postpone limit waits for a forced refresh, outside the
// blackout, and keeps the limit. The debt is sampled and the request raised at once, and the check of the wait
// stands only if no refresh issued in between.
task automatic test_switch_near_limit();
  logic [31:0] ref_status;
  longint limit;
  longint blackout;
  longint script;
  longint sampled;
  int debt;
  int threshold;
  int refresh_in_gap;
  int refresh_in_wait;
  int traffic_in_wait;
  bit abort;
  hot_setup(0, 2082, 260);
  install_marked_scripts(1);
  threshold = dispatch_threshold(force_per_bank, 8, 2);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 64, '1, 15);
  log_refresh.delete();
  refresh_log_on = 1;
  limit = cycle + 40000;
  do begin
    repeat (16) @(posedge clk);
    worst_debt(debt, ref_status);
    sampled = cycle;
  end while (debt < 7 && cycle < limit);
  fork
    fc_request(1);
  join_none
  $display("REF_STATUS %h at %0d, readiness threshold %0d", ref_status[15:0], sampled, threshold);
  if (debt < 7) tb_error($sformatf("refresh debt reached only %h under load", ref_status[15:0]));
  marked_blackout(1, force_per_bank ? "switch_blackout_near_limit_pb" : "switch_blackout_near_limit", 0, abort,
                  blackout, script);
  refresh_log_on = 0;
  if (abort) tb_error("switch near the postpone limit aborted");
  refresh_in_gap = 0;
  refresh_in_wait = 0;
  foreach (log_refresh[i]) begin
    if (log_refresh[i] >= sampled - 6 && log_refresh[i] <= fc_req_cycle) refresh_in_gap++;
    if (log_refresh[i] > fc_req_cycle && log_refresh[i] < mark_first_cycle) refresh_in_wait++;
  end
  traffic_in_wait = 0;
  foreach (log_traffic[i]) if (log_traffic[i] > fc_req_cycle && log_traffic[i] < mark_first_cycle) traffic_in_wait++;
  $display("request at %0d, first script instruction by %0d, %0d refreshes and %0d traffic commands in between",
           fc_req_cycle, mark_first_cycle, refresh_in_wait, traffic_in_wait);
  if (debt > threshold && refresh_in_gap == 0 && refresh_in_wait == 0) begin
    tb_error($sformatf("switch dispatched at debt %0d, above the readiness threshold %0d, with no refresh first", debt,
                       threshold));
  end
  repeat (600) @(posedge clk);
  background_stop();
  irq_expect(IRQ_REF_OVERDUE, 0);
endtask

// derating toggled by the MR4 code under traffic with many row misses, checked by the device model and the monitor
task automatic test_derate_edges();
  longint duration;
  int hot_polls;
  int code_flips;
  int edge_pairs;
  logic [NUM_CH-1:0] hot_before;
  bit abort;
  hot_setup(0, 2082, 260, 1);
  mr4_code = {NUM_RANKS * 2{8'h03}};
  prefill(34'h0100_0000, 32768);
  set_pacing(90, 90, 90);
  background(34'h0100_0000, 1 << 20, 48, '1, 3);
  hot_polls = 0;
  code_flips = 0;
  fork
    begin
      while (bg_run) begin
        @(posedge clk);
        for (int ch = 0; ch < NUM_CH; ch++) if (mon_derate[ch] && !hot_before[ch]) hot_polls++;
        hot_before = mon_derate;
      end
    end
  join_none
  for (int n = 0; n < 24; n++) begin
    repeat ($urandom_range(150, 600)) @(posedge clk);
    mr4_code = {NUM_RANKS * 2{(n % 2 == 0) ? 8'h06 : 8'h03}};
    code_flips++;
    if (n == 10) begin
      switch_to(1, duration, abort);
      if (abort) tb_error("switch during derating aborted");
    end
    if (n == 16) begin
      switch_to(0, duration, abort);
      if (abort) tb_error("switch back during derating aborted");
    end
  end
  background_stop();
  edge_pairs = tb_top.g_chan[0].u_dev.derate_edges + tb_top.g_chan[1].u_dev.derate_edges;
  $display("%0d MR4 code changes, %0d MR4 reads that turned the monitor's derating on, %0d command pairs across them",
           code_flips, hot_polls, edge_pairs);
  if (hot_polls < 4) tb_error($sformatf("only %0d MR4 reads turned derating on", hot_polls));
  if (edge_pairs == 0) tb_error("no command pair close to its derated spacing across an MR4 read that turned it on");
endtask

// Rank 0 of each channel is kept busy while rank 1 idles, and MR4 polls come only every 1024 cycles, so an
// unforced poll of rank 0 waits a long time for a gap. The idle rank's owed refresh must not wait behind it.
task automatic test_mr4_poll_refresh();
  logic [31:0] ref_status;
  longint stop;
  int worst_idle;
  int mrr_before;
  hot_setup(1, 2082, 260, 64);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 64, '1, 15);
  mrr_before = cmds_of(CMD_MRR);
  worst_idle = -8;
  stop = cycle + 16000;
  while (cycle < stop) begin
    repeat (24) @(posedge clk);
    reg_read(REG_REF_STATUS, ref_status);
    if ($signed(ref_status[7:4]) > worst_idle) worst_idle = $signed(ref_status[7:4]);
    if ($signed(ref_status[15:12]) > worst_idle) worst_idle = $signed(ref_status[15:12]);
  end
  background_stop();
  $display("%0d MR4 reads, highest debt of the idle ranks %0d", cmds_of(CMD_MRR) - mrr_before, worst_idle);
  if (cmds_of(CMD_MRR) == mrr_before) tb_error("no MR4 poll issued");
  if (rank1_act_count != 0) tb_error("traffic reached rank 1");
  if (worst_idle > 1) tb_error($sformatf("an idle rank's debt reached %0d while MR4 polls waited", worst_idle));
  irq_expect(IRQ_REF_OVERDUE, 0);
endtask

task automatic run_test_review(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ar_outstanding_hp": test_ar_outstanding_hp();
    "seq_illegal_cas": test_seq_illegal_cas();
    "reset_switch_quiesce": reset_at_stage(RST_QUIESCE);
    "reset_switch_before_swap": reset_at_stage(RST_BEFORE_SWAP);
    "reset_switch_after_swap": reset_at_stage(RST_AFTER_SWAP);
    "reset_switch_phy_wait": reset_at_stage(RST_PHY_WAIT);
    "reset_switch_phy_open": reset_at_stage(RST_PHY_OPEN);
    "reset_switch_phy_done": reset_at_stage(RST_PHY_DONE);
    "reset_phyupd_ack": reset_at_stage(RST_PHYUPD_ACK);
    "reset_phyupd_pending": reset_at_stage(RST_PHYUPD_PENDING);
    "fault_after_swap_rsp": test_fault_after_swap_rsp(0);
    "fault_after_swap_reg": test_fault_after_swap_rsp(1);
    "switch_near_limit": test_switch_near_limit();
    "switch_near_limit_pb": begin
      force_per_bank = 1;
      test_switch_near_limit();
    end
    "derate_edges": test_derate_edges();
    "mr4_poll_refresh": test_mr4_poll_refresh();
    "mr4_poll_refresh_pb": begin
      force_per_bank = 1;
      test_mr4_poll_refresh();
    end
    "blackout_pairs": test_blackout_pairs();
    "blackout_full_queues": test_blackout_full_queues();
    "blackout_debt": test_blackout_debt();
    "blackout_max_debt": test_blackout_max_debt();
    "blackout_max_debt_pb": begin
      force_per_bank = 1;
      test_blackout_max_debt();
    end
    "blackout_after_refab": test_blackout_after_ref();
    "blackout_after_refpb": begin
      force_per_bank = 1;
      test_blackout_after_ref();
    end
    "blackout_after_srx": test_blackout_after_srx();
    default: found = 1'b0;
  endcase
endtask
