bit bg_run;


// best-effort traffic from the given ports until bg_run drops
task automatic background(input logic [AXI_ADDR_W-1:0] base, input longint span, input int max_open,
                          input logic [NUM_PORTS-1:0] ports = '1, input int max_len = 7);
  bg_run = 1;
  fork
    begin
      while (bg_run) begin
        fly_tb_txn t;
        int p;
        do p = $urandom_range(NUM_PORTS - 1); while (!ports[p]);
        t = random_txn(p, $urandom_range(1), base, span, max_len);
        t.id = AXI_ID_W'($urandom_range(0, 11));
        t.qos = 4'($urandom_range(0, map_cfg.qos_thr - 1));
        t.lock = 0;
        send(t);
        while (bg_run && sent - completed() >= max_open) @(posedge clk);
      end
    end
  join_none
endtask

task automatic background_stop();
  bg_run = 0;
  @(posedge clk);
  wait_done();
endtask

task automatic irq_expect(input int bit_index, input bit expected);
  logic [31:0] status;
  reg_read(REG_IRQ_STATUS, status);
  if (status[bit_index] !== expected) begin
    tb_error($sformatf("IRQ_STATUS bit %0d is %0d, expected %0d (status %h)", bit_index, status[bit_index], expected,
                       status));
  end
  if (expected) reg_write(REG_IRQ_STATUS, 32'(1) << bit_index);
endtask

// irq against IRQ_STATUS and IRQ_ENABLE, a cycle after the last register write
task automatic irq_consistent();
  logic [31:0] status;
  logic [31:0] enable;
  reg_read(REG_IRQ_STATUS, status);
  reg_read(REG_IRQ_ENABLE, enable);
  @(posedge clk);
  if (irq !== |(status & enable)) begin
    tb_error($sformatf("irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", irq, status, enable));
  end
endtask

task automatic check_active_sp(input int sp);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (int'(status[1:0]) != sp) tb_error($sformatf("STATUS.ACTIVE_SP %0d, expected %0d", status[1:0], sp));
  if (int'(clock_sp) != sp) tb_error($sformatf("clock at set point %0d, expected %0d", clock_sp, sp));
endtask

// one switch from the request port or the register, timed from request to response
task automatic switch_to(input int sp, output longint duration, output bit abort, input bit via_reg = 0);
  longint start;
  longint rsp_cycle;
  if (via_reg) begin
    reg_write(REG_SEQ_CTRL, {28'd0, 2'(sp), 2'b10});
    start = cycle;
  end else begin
    fc_request(sp);
    start = fc_req_cycle;
  end
  fc_wait(abort, rsp_cycle);
  duration = rsp_cycle - start;
  if (!abort) active_sp = sp;
endtask

// a switch under traffic: from the last traffic command before the phy handshake to the first one after
task automatic switch_blackout(input int sp, output longint blackout, output bit abort);
  fork
    fc_request(sp);
  join_none
  measure_blackout(sp, blackout, abort);
endtask

// blackout of a switch already requested, up to its first traffic command
task automatic measure_blackout(input int sp, output longint blackout, output bit abort, input bit at_request = 0);
  longint gap_start;
  longint rsp_cycle;
  longint limit;
  longint first;
  longint refab_before;
  longint srx_before[NUM_CH];
  int taken;

  // with at_request the refresh and SRX are taken as of the request, because the schedulers start none after
  // dispatch and a REFab that pays the script's debt must not move the start
  taken = fc_req_taken;
  limit = cycle + 20000;
  if (at_request) while (fc_req_taken == taken && cycle < limit) @(posedge clk);
  refab_before = refab_cycle;
  srx_before = srx_cycle;
  while (phy_init_start !== 1'b1 && cycle < limit) @(posedge clk);
  if (!at_request) begin
    refab_before = refab_cycle;
    srx_before = srx_cycle;
  end

  // quiesce is requested only after a running all-bank refresh or tXSR ends, and no traffic can pass it before
  gap_start = last_traffic_cycle;
  if (refab_before >= 0 && refab_before + longint'(tim_bank[active_sp].rfc_ab) > gap_start) begin
    gap_start = refab_before + longint'(tim_bank[active_sp].rfc_ab);
  end
  for (int ch = 0; ch < NUM_CH; ch++) begin
    if (srx_before[ch] >= 0 && srx_before[ch] + longint'(tim_bank[active_sp].xsr) > gap_start) begin
      gap_start = srx_before[ch] + longint'(tim_bank[active_sp].xsr);
    end
  end
  for (int ch = 0; ch < NUM_CH; ch++) first_traffic_after[ch] = -1;
  fc_wait(abort, rsp_cycle);
  if (!abort) active_sp = sp;
  limit = cycle + 2000;
  while (first_traffic_after[0] < 0 && first_traffic_after[1] < 0 && cycle < limit) @(posedge clk);
  if (first_traffic_after[0] < 0 && first_traffic_after[1] < 0) begin
    tb_error("no traffic command after the switch");
    blackout = -1;
    return;
  end
  first = first_traffic_after[0];
  if (first < 0 || (first_traffic_after[1] >= 0 && first_traffic_after[1] < first)) first = first_traffic_after[1];
  blackout = first - gap_start;
endtask

// switches idle, under traffic, by port and by register, to each set point and to the active one
task automatic test_fswitch();
  longint idle_cycles[NUM_SP][NUM_SP];
  longint duration;
  longint blackout;
  longint start;
  int cmds_before;
  bit abort;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);

  // idle switches give each script's own cycles
  switch_to(1, idle_cycles[0][1], abort);
  if (abort) tb_error("idle switch 0 to 1 aborted");
  check_active_sp(1);
  irq_expect(IRQ_FC_DONE, 1);
  switch_to(2, idle_cycles[1][2], abort, 1);
  if (abort) tb_error("idle switch 1 to 2 aborted");
  check_active_sp(2);
  switch_to(0, idle_cycles[2][0], abort);
  if (abort) tb_error("idle switch 2 to 0 aborted");
  check_active_sp(0);
  switch_to(2, idle_cycles[0][2], abort);
  switch_to(1, idle_cycles[2][1], abort);
  switch_to(0, idle_cycles[1][0], abort, 1);
  check_active_sp(0);
  irq_expect(IRQ_FC_DONE, 1);
  irq_consistent();

  // a request for the active set point completes without a script
  cmds_before = cmd_count[0][CMD_MRW] + cmd_count[1][CMD_MRW];
  switch_to(0, duration, abort);
  if (abort || duration < 2) tb_error($sformatf("switch to the active set point: abort %0d after %0d cycles", abort,
                                                duration));
  if (cmd_count[0][CMD_MRW] + cmd_count[1][CMD_MRW] != cmds_before) tb_error("a script ran for the active set point");
  irq_expect(IRQ_FC_DONE, 1);

  // under traffic the blackout stays within the script's own cycles and the quiesce budget
  prefill(34'h0020_0000, 16384);
  background(34'h0020_0000, 16384, 48);
  repeat (400) @(posedge clk);
  switch_blackout(1, blackout, abort);
  figure("switch_blackout_0_to_1", blackout, idle_cycles[0][1] + 64);
  repeat (600) @(posedge clk);
  switch_blackout(2, blackout, abort);
  figure("switch_blackout_1_to_2", blackout, idle_cycles[1][2] + 64);
  repeat (300) @(posedge clk);
  switch_blackout(0, blackout, abort);
  figure("switch_blackout_2_to_0", blackout, idle_cycles[2][0] + 64);
  repeat (400) @(posedge clk);
  background_stop();
  check_active_sp(0);
  irq_expect(IRQ_FC_DONE, 1);
  irq_expect(IRQ_FC_ABORT, 0);
endtask

// the phy takes the request and never finishes, so the script times out and returns to the origin
task automatic test_switch_timeout_abort();
  longint duration;
  bit abort;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 32);
  repeat (300) @(posedge clk);
  phy_knobs.init_no_finish = 1;
  switch_to(1, duration, abort);
  phy_knobs.init_no_finish = 0;
  if (!abort) tb_error("switch with a stuck phy did not abort");
  repeat (200) @(posedge clk);
  check_active_sp(0);
  irq_expect(IRQ_FC_ABORT, 1);
  irq_consistent();

  // a phy that never answers at all
  phy_knobs.init_no_answer = 1;
  switch_to(2, duration, abort);
  phy_knobs.init_no_answer = 0;
  if (!abort) tb_error("switch with a silent phy did not abort");
  check_active_sp(0);
  irq_expect(IRQ_FC_ABORT, 1);

  // the next switch goes through
  switch_to(1, duration, abort);
  if (abort) tb_error("switch after an abort aborted");
  check_active_sp(1);
  repeat (300) @(posedge clk);
  switch_to(0, duration, abort);
  background_stop();
  check_active_sp(0);
endtask

// microcode words built from their fields
function automatic logic [31:0] uc_cmd(cmd_e cmd, int swap = 0, int ma = 0, int op = 0);
  return {4'(OP_CMD), 4'(cmd), 2'b11, 2'b11, 2'(swap), 3'd0, 6'(ma), 1'b0, 8'(op)};
endfunction

function automatic logic [31:0] uc_word(uc_op_e op, int low = 0);
  return {4'(op), 28'(low)};
endfunction

// an illegal word after the swap mark keeps the buses until a recovery script runs
task automatic test_fault_after_swap();
  logic [31:0] words[$];
  logic [31:0] status;
  longint traffic_before;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  prefill(34'h0020_0000, 4096);

  // fault script at 0x200 for set point 1, recovery at 0x220
  words = '{uc_word(OP_QUIESCE), uc_cmd(CMD_PREAB), uc_cmd(CMD_MRW, SWAP_TARGET, 13, 8'h40), 32'hc000_0000};
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_UC_ADDR, 32'h200);
  foreach (words[i]) reg_write(REG_UC_DATA, words[i]);
  words = '{uc_cmd(CMD_MRW, SWAP_ORIGIN, 13, 8'h00), uc_word(OP_RELEASE), uc_word(OP_END)};
  reg_write(REG_UC_ADDR, 32'h220);
  foreach (words[i]) reg_write(REG_UC_DATA, words[i]);
  reg_write(REG_SEQ_ENTRY01, {6'd0, 10'h200, 6'd0, 10'(entry_fc[0])});
  reg_write(REG_SEQ_START, 32'h220);
  reg_write(REG_CTRL, 32'h1);

  background(34'h0020_0000, 4096, 24);
  repeat (200) @(posedge clk);
  fc_request(1);
  repeat (300) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (!status[3]) tb_error("sequencer not halted after the illegal word");
  if (!status[4]) tb_error("sequencer gave up the buses after a fault behind a swap mark");
  irq_expect(IRQ_SEQ_FAULT, 1);
  traffic_before = last_traffic_cycle;
  repeat (200) @(posedge clk);
  if (last_traffic_cycle != traffic_before) tb_error("traffic issued while the faulted sequencer held the buses");

  // recovery by a software start
  reg_write(REG_SEQ_CTRL, 32'h1);
  wait_seq_idle(5000);
  reg_read(REG_STATUS, status);
  if (status[4]) tb_error("sequencer still owns the buses after the recovery script");
  repeat (300) @(posedge clk);
  background_stop();
endtask

// a switch requested under the configuration hold waits for its release
task automatic test_cfg_hold_reload();
  logic [TBANK_WORDS-1:0][31:0] words;
  longint rsp_cycle;
  int mrw_before;
  bit abort;
  bring_up();
  reg_write(REG_CTRL, 32'h3);
  fc_request(1);
  mrw_before = cmd_count[0][CMD_MRW];

  // reload the switch script and the target bank while the request waits
  load_image(image_file);
  reg_write(REG_CTRL, 32'h3);
  words = tbank_words(profile(1));
  for (int w = 0; w < TBANK_WORDS; w++) reg_write(REG_TBANK0 + REG_TBANK_STEP + APB_ADDR_W'(4 * w), words[w]);
  repeat (200) @(posedge clk);
  if (fc_rsp_abort_q.size() != 0 || cmd_count[0][CMD_MRW] != mrw_before) tb_error("switch ran during the hold");
  reg_write(REG_CTRL, 32'h1);
  fc_wait(abort, rsp_cycle);
  if (abort) tb_error("switch after the hold aborted");
  active_sp = 1;
  check_active_sp(1);

  // the hold refuses nothing it should take, and refuses microcode without it
  reg_write_expect(REG_UC_DATA, 32'h0, 1);
  reg_write_expect(REG_TBANK0 + 12'h4, 32'h0, 1);
  prefill(34'h0020_0000, 2048);
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, 34'h0020_0000 + AXI_ADDR_W'(p * 256), 15));
  wait_done();
endtask

// a switch requested in the cycle after an all-bank or per-bank refresh
task automatic test_switch_after_refab();
  longint blackout;
  longint idle;
  longint seen;
  bit abort;
  int per_bank;
  if (!$value$plusargs("PERBANK=%d", per_bank)) per_bank = force_per_bank;
  bring_up(0);
  if (per_bank) begin
    reg_write(REG_DEV, 32'h0000_1004);
    dev_cfg.ref_per_bank = 1;
  end

  // a shorter all-bank interval brings the refresh sooner under load
  tim_bank[0].refi = 16'd400;
  reg_write(REG_TBANK0 + 12'h20, {tim_bank[0].refi_pb, tim_bank[0].refi});
  reg_write(REG_CTRL, 32'h1);
  switch_to(1, idle, abort);
  switch_to(0, idle, abort);
  prefill(34'h0020_0000, 16384);
  background(34'h0020_0000, 16384, 48);
  for (int round = 0; round < 2; round++) begin
    seen = per_bank ? refpb_cycle : refab_cycle;
    while ((per_bank ? refpb_cycle : refab_cycle) == seen) @(posedge clk);
    switch_blackout(round == 0 ? 1 : 0, blackout, abort);
    if (abort) tb_error("switch after a refresh aborted");
    figure($sformatf("switch_blackout_after_ref_%0d", round), blackout, idle + 64);
  end
  background_stop();
endtask

// refresh debt driven to its limit under traffic, then a switch
task automatic test_switch_max_debt();
  logic [31:0] ref_status;
  longint duration;
  longint limit;
  bit abort;
  int per_bank;
  if (!$value$plusargs("PERBANK=%d", per_bank)) per_bank = force_per_bank;
  bring_up(0);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  if (per_bank) begin
    reg_write(REG_DEV, 32'h0000_1004);
    dev_cfg.ref_per_bank = 1;
  end

  // short intervals bring the debt up within the test, and refresh more often than the device needs
  tim_bank[0].refi = 16'd400;
  tim_bank[0].refi_pb = 16'd50;
  reg_write(REG_TBANK0 + 12'h20, {tim_bank[0].refi_pb, tim_bank[0].refi});
  reg_write(REG_CTRL, 32'h1);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 64, '1, 15);
  limit = cycle + 20000;
  do begin
    repeat (32) @(posedge clk);
    reg_read(REG_REF_STATUS, ref_status);
  end while ($signed(ref_status[3:0]) < 7 && $signed(ref_status[11:8]) < 7 && cycle < limit);
  if (cycle >= limit) $display("refresh debt reached only %h under load", ref_status[15:0]);
  switch_to(1, duration, abort);
  if (abort) tb_error("switch at high refresh debt aborted");
  repeat (500) @(posedge clk);
  switch_to(0, duration, abort);
  background_stop();
  irq_expect(IRQ_REF_OVERDUE, 0);
endtask

// a phy update request is served by its script while traffic runs
task automatic test_phyupd();
  bring_up();
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 32);
  repeat (300) @(posedge clk);
  for (int n = 0; n < 3; n++) begin
    longint limit;
    phy_knobs.phyupd_request = 1;
    limit = cycle + 5000;
    while (phy_phyupd_ack !== 1'b1 && cycle < limit) @(posedge clk);
    while (phy_phyupd_req === 1'b1 && cycle < limit) @(posedge clk);
    phy_knobs.phyupd_request = 0;
    if (cycle >= limit) tb_error("phy update request not served");
    repeat (400) @(posedge clk);
  end

  // a request that arrives during a switch is served after it
  begin
    longint rsp_cycle;
    longint ack_cycle;
    longint limit;
    bit abort;
    fork
      fc_request(1);
    join_none
    limit = cycle + 5000;
    while (phy_init_start !== 1'b1 && cycle < limit) @(posedge clk);
    phy_knobs.phyupd_request = 1;
    ack_cycle = -1;
    fork
      begin
        while (phy_phyupd_ack !== 1'b1 && cycle < limit + 20000) @(posedge clk);
        ack_cycle = cycle;
      end
    join_none
    fc_wait(abort, rsp_cycle);
    active_sp = 1;
    while (ack_cycle < 0 && cycle < limit + 20000) @(posedge clk);
    phy_knobs.phyupd_request = 0;
    if (ack_cycle < 0 || ack_cycle < rsp_cycle) begin
      tb_error($sformatf("phy update acknowledged at %0d, switch ended at %0d", ack_cycle, rsp_cycle));
    end
    repeat (400) @(posedge clk);
  end
  background_stop();
endtask

// a write and a read of one chunk queued while the sequencer holds the buses
task automatic test_quiesce_same_addr();
  fly_tb_txn w;
  fly_tb_txn r;
  longint rsp_cycle;
  longint limit;
  bit abort;
  bring_up();
  prefill(34'h0020_0000, 4096);
  fork
    fc_request(1);
  join_none
  limit = cycle + 5000;
  while (phy_init_start !== 1'b1 && cycle < limit) @(posedge clk);
  w = make(0, 1, 34'h0020_0040, 1);
  w.fill(1);
  send(w);
  r = make(1, 0, 34'h0020_0040, 1);
  r.delay = 1;
  send(r);
  send(make(2, 1, 34'h0020_0080, 1));
  send(make(2, 0, 34'h0020_0080, 1, 4, BURST_INCR, 1));
  fc_wait(abort, rsp_cycle);
  active_sp = 1;
  wait_done();
  send(make(1, 0, 34'h0020_0040, 1));
  wait_done();
endtask

// mr4 polling walks the rate codes, derating and over-temperature, and a rise during a switch
task automatic test_mr4_derate();
  logic [31:0] ref_status;
  longint rsp_cycle;
  bit abort;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  reg_write(REG_REF, 32'h0004_0028);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 32);
  repeat (600) @(posedge clk);
  mr4_code = {NUM_RANKS * 2{8'h06}};
  repeat (800) @(posedge clk);
  reg_read(REG_REF_STATUS, ref_status);
  if (ref_status[17:16] != 2'b11) tb_error($sformatf("derating not on after MR4 code 6: REF_STATUS %h", ref_status));
  mr4_code = {NUM_RANKS * 2{8'h07}};
  repeat (800) @(posedge clk);
  irq_expect(IRQ_OVERTEMP, 1);
  mr4_code = {NUM_RANKS * 2{8'h03}};
  repeat (800) @(posedge clk);
  reg_read(REG_REF_STATUS, ref_status);
  if (ref_status[17:16] != 2'b00) tb_error($sformatf("derating still on after MR4 code 3: REF_STATUS %h", ref_status));

  // derating rises during a switch
  fork
    fc_request(1);
  join_none
  while (phy_init_start !== 1'b1) @(posedge clk);
  mr4_code = {NUM_RANKS * 2{8'h06}};
  $display("%0d (%0t): MR4 code 6 during the switch", cycle, $realtime);
  fc_wait(abort, rsp_cycle);
  $display("%0d (%0t): switch done", cycle, $realtime);
  if (abort) tb_error("switch aborted");
  active_sp = 1;
  repeat (800) @(posedge clk);
  background_stop();
endtask

// refresh and traffic in per-bank mode with the device models counting refreshes
task automatic test_refresh_pb();
  bring_up(0);
  reg_write(REG_DEV, 32'h0000_1004);
  dev_cfg.ref_per_bank = 1;
  reg_write(REG_CTRL, 32'h1);
  prefill(34'h0020_0000, 16384);
  set_pacing(80, 80, 80);
  background(34'h0020_0000, 16384, 40);
  repeat (6000) @(posedge clk);
  background_stop();
  if (cmd_count[0][CMD_REFPB] == 0 || cmd_count[1][CMD_REFPB] == 0) tb_error("no per-bank refresh issued");
endtask

// self-refresh entry at high debt, exit and re-entry, with power-down in between
task automatic test_self_refresh();
  logic [31:0] ref_status;
  int srx_held;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 48, '1, 15);
  repeat (3000) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h1);
  srx_held = cmd_count[0][CMD_SRX] + cmd_count[1][CMD_SRX];
  repeat (400) @(posedge clk);
  bg_run = 0;
  wait_done();
  repeat (600) @(posedge clk);
  reg_read(REG_REF_STATUS, ref_status);
  if (ref_status[22] !== 1'b1 || ref_status[24] !== 1'b1) begin
    tb_error($sformatf("ranks not in self-refresh: REF_STATUS %h", ref_status));
  end
  if (cmd_count[0][CMD_SRE] == 0 || cmd_count[1][CMD_SRE] == 0) tb_error("no SRE issued");

  // the request holds the ranks in self-refresh, so a read waits for its release
  begin
    int srx_before;
    fly_tb_txn r;
    srx_before = cmd_count[0][CMD_SRX] + cmd_count[1][CMD_SRX];
    r = make(0, 0, 34'h0020_0000, 3);
    send(r);
    repeat (3000) @(posedge clk);
    if (cmd_count[0][CMD_SRX] + cmd_count[1][CMD_SRX] != srx_before || r.done) begin
      tb_error("self-refresh left with a request queued while PWR_CTRL.SR_REQ was set");
    end
    if (cmd_count[0][CMD_SRX] + cmd_count[1][CMD_SRX] != srx_held) begin
      tb_error($sformatf("%0d SRX while PWR_CTRL.SR_REQ was set", cmd_count[0][CMD_SRX] + cmd_count[1][CMD_SRX] -
                                                                      srx_held));
    end
    reg_write(REG_PWR_CTRL, 32'h0);
    wait_done();
  end

  // a short stay out of self-refresh and back in
  repeat (200) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h1);
  repeat (2000) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h0);
  reg_write(REG_PWR, 32'h0000_0010);
  background(34'h0020_0000, 8192, 8);
  repeat (1500) @(posedge clk);
  background_stop();
  repeat (200) @(posedge clk);
  reg_read(REG_REF_STATUS, ref_status);
  if (ref_status[18] !== 1'b1) tb_error($sformatf("idle rank not in power-down: REF_STATUS %h", ref_status));
  send(make(1, 0, 34'h0020_0100, 3));
  wait_done();
  irq_expect(IRQ_REF_OVERDUE, 0);
endtask

task automatic wait_ref_status(input int bit_index, input bit value, input longint limit, output logic [31:0] status);
  longint start;
  start = cycle;
  do begin
    repeat (16) @(posedge clk);
    reg_read(REG_REF_STATUS, status);
  end while (status[bit_index] !== value && cycle - start < limit);
  if (status[bit_index] !== value) tb_error($sformatf("REF_STATUS bit %0d not %0d: %h", bit_index, value, status));
endtask

// debt built under traffic is paid before self-refresh entry
task automatic test_sr_entry_debt();
  logic [31:0] status;
  longint limit;
  int per_bank;
  if (!$value$plusargs("PERBANK=%d", per_bank)) per_bank = force_per_bank;
  bring_up(0);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  if (per_bank) begin
    reg_write(REG_DEV, 32'h0000_1004);
    dev_cfg.ref_per_bank = 1;
  end
  // shorter intervals build the debt within the test, and per-bank refresh still outpaces them
  tim_bank[0].refi = 16'd400;
  tim_bank[0].refi_pb = 16'd130;
  reg_write(REG_TBANK0 + 12'h20, {tim_bank[0].refi_pb, tim_bank[0].refi});
  reg_write(REG_CTRL, 32'h1);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 64, '1, 15);
  limit = cycle + 20000;
  do begin
    repeat (32) @(posedge clk);
    reg_read(REG_REF_STATUS, status);
    if ($test$plusargs("SHOW_DEBT")) $display("%0d: REF_STATUS %h", cycle, status);
  end while ($signed(status[3:0]) < 5 && cycle < limit);
  $display("debt before the self-refresh request: %h", status[15:0]);
  reg_write(REG_PWR_CTRL, 32'h1);
  bg_run = 0;
  wait_done();
  wait_ref_status(22, 1, 4000, status);
  wait_ref_status(24, 1, 4000, status);
  if ($signed(status[3:0]) > 0 || $signed(status[11:8]) > 0) begin
    tb_error($sformatf("self-refresh entered with debt: REF_STATUS %h", status));
  end
  repeat (3000) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h0);
  wait_ref_status(22, 0, 4000, status);
  send(make(0, 0, 34'h0020_0000, 15));
  wait_done();
  irq_expect(IRQ_REF_OVERDUE, 0);
endtask

// a short stay out of self-refresh still pays the refresh that the exit owes
task automatic test_sr_reentry();
  logic [31:0] status;
  int refs_before[NUM_CH];
  int per_bank;
  if (!$value$plusargs("PERBANK=%d", per_bank)) per_bank = force_per_bank;
  bring_up(0);
  if (per_bank) begin
    reg_write(REG_DEV, 32'h0000_1004);
    dev_cfg.ref_per_bank = 1;
  end
  reg_write(REG_CTRL, 32'h1);
  for (int round = 0; round < 3; round++) begin
    reg_write(REG_PWR_CTRL, 32'h1);
    wait_ref_status(22, 1, 4000, status);
    wait_ref_status(24, 1, 4000, status);
    repeat (500) @(posedge clk);
    reg_write(REG_PWR_CTRL, 32'h0);
    wait_ref_status(22, 0, 4000, status);
    for (int ch = 0; ch < NUM_CH; ch++) refs_before[ch] = cmd_count[ch][CMD_REFAB] + cmd_count[ch][CMD_REFPB];
    reg_write(REG_PWR_CTRL, 32'h1);
    wait_ref_status(22, 1, 4000, status);
    wait_ref_status(24, 1, 4000, status);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int paid;
      paid = cmd_count[ch][CMD_REFAB] + cmd_count[ch][CMD_REFPB] - refs_before[ch];
      if (per_bank ? (cmd_count[ch][CMD_REFAB] == 0 && paid < 8) : paid < 1) begin
        tb_error($sformatf("ch%0d re-entered self-refresh after %0d refreshes", ch, paid));
      end
    end
    reg_write(REG_PWR_CTRL, 32'h0);
    wait_ref_status(22, 0, 4000, status);
    send(make(round % NUM_PORTS, 0, 34'h0020_0000, 3));
    wait_done();
  end
endtask

// ranks, byte mode and refresh mode from plusargs, with random traffic, mr4 polling and a switch each way
task automatic test_modes();
  int ranks;
  int byte_mode;
  int per_bank;
  longint duration;
  longint span;
  logic [31:0] ref_status;
  bit abort;
  if (!$value$plusargs("RANKS=%d", ranks)) ranks = force_ranks;
  if (!$value$plusargs("BYTE=%d", byte_mode)) byte_mode = force_byte_mode;
  if (!$value$plusargs("PERBANK=%d", per_bank)) per_bank = force_per_bank;
  reg_write(REG_DEV, {19'd0, 5'd16, 5'd0, 1'(per_bank), 1'(byte_mode), 1'(ranks == 2)});
  dev_cfg.byte_mode = 1'(byte_mode);
  dev_cfg.ref_per_bank = 1'(per_bank);
  if (ranks == 2) begin
    // rank on address bit 15, rows above it, so a short run reaches both ranks
    reg_write(REG_CAPACITY, 32'h0000_1000);
    reg_write(REG_MAP1, {2'd0, 5'd16, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11});
    reg_write(REG_MAP2, {2'd0, 5'd22, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17});
    reg_write(REG_MAP3, {2'd0, 5'd28, 5'd27, 5'd26, 5'd25, 5'd24, 5'd23});
    reg_write(REG_MAP4, {7'd0, 5'd0, 5'd10, 5'd9, 5'd8, 5'd7});
  end
  bring_up(0);
  reg_write(REG_REF, 32'h0008_0028);
  reg_write(REG_CTRL, 32'h1);

  // two ranks are told apart by address bit 15
  span = 65536;
  prefill(34'h0040_0000, span);
  set_pacing(80, 80, 80);
  background(34'h0040_0000, span, 48);
  repeat (1500) @(posedge clk);
  if (byte_mode) begin
    mr4_code[0][1] = 8'h06;
    mr4_code[1][1] = 8'h06;
    repeat (600) @(posedge clk);
    reg_read(REG_REF_STATUS, ref_status);
    if (ref_status[17:16] != 2'b11) tb_error($sformatf("second die's MR4 code ignored: REF_STATUS %h", ref_status));
    mr4_code = {NUM_RANKS * 2{8'h03}};
  end
  switch_to(1, duration, abort);
  if (abort) tb_error("switch to 1 aborted");
  repeat (1500) @(posedge clk);
  switch_to(0, duration, abort);
  if (abort) tb_error("switch to 0 aborted");
  repeat (1000) @(posedge clk);
  background_stop();
  if (ranks == 2 && (cmd_count[0][CMD_ACT] == 0 || cmd_count[1][CMD_ACT] == 0)) tb_error("no ACT seen");
  if (ranks == 2 && rank1_act_count == 0) tb_error("no ACT to rank 1");
  irq_expect(IRQ_REF_OVERDUE, 0);
endtask

// sequencer faults without a swap mark release the buses, and a software start runs again
task automatic test_seq_faults();
  logic [31:0] status;
  logic [31:0] scripts[4][$];
  int entry[4];
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  prefill(34'h0020_0000, 4096);

  // illegal word while holding the buses, call overflow, return underflow, running off the end
  entry = '{12'h200, 12'h210, 12'h220, 12'h3fe};
  scripts[0] = '{uc_word(OP_QUIESCE), uc_cmd(CMD_PREAB), 32'hd000_0000};
  scripts[1] = '{uc_word(OP_CALL, 12'h210)};
  scripts[2] = '{uc_word(OP_RET)};
  scripts[3] = '{uc_word(OP_WAIT, 4), uc_word(OP_WAIT, 4)};
  reg_write(REG_CTRL, 32'h2);
  for (int k = 0; k < 4; k++) begin
    reg_write(REG_UC_ADDR, 32'(entry[k]));
    foreach (scripts[k][i]) reg_write(REG_UC_DATA, scripts[k][i]);
  end
  reg_write(REG_UC_ADDR, 32'h230);
  reg_write(REG_UC_DATA, uc_word(OP_END));
  reg_write(REG_CTRL, 32'h1);

  background(34'h0020_0000, 4096, 16);
  for (int k = 0; k < 4; k++) begin
    reg_write(REG_SEQ_START, 32'(entry[k]));
    reg_write(REG_SEQ_CTRL, 32'h1);
    repeat (200) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (!status[3]) tb_error($sformatf("script at %h: sequencer not halted", entry[k]));
    if (status[4]) tb_error($sformatf("script at %h: buses kept after a fault with no swap mark", entry[k]));
    irq_expect(IRQ_SEQ_FAULT, 1);

    // a software start after the fault runs
    reg_write(REG_SEQ_START, 32'h230);
    reg_write(REG_SEQ_CTRL, 32'h1);
    wait_seq_idle(2000);
  end
  repeat (200) @(posedge clk);
  background_stop();
endtask

// rank 0 of both channels into self-refresh by request, with no traffic left queued
task automatic enter_self_refresh();
  logic [31:0] status;
  reg_write(REG_PWR_CTRL, 32'h1);
  wait_ref_status(22, 1, 4000, status);
  wait_ref_status(24, 1, 4000, status);
endtask

// drive a switch request in the cycle after the next SRX on either channel
task automatic request_after_srx(input int sp);
  longint seen[NUM_CH];
  bit moved;
  seen = srx_cycle;
  moved = 0;
  while (!moved) begin
    @(negedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) if (srx_cycle[ch] != seen[ch]) moved = 1;
  end
  fc_request(sp);
endtask

function automatic longint srx_first();
  longint first;
  first = srx_cycle[0];
  for (int ch = 1; ch < NUM_CH; ch++) if (srx_cycle[ch] < first) first = srx_cycle[ch];
  return first;
endfunction

function automatic longint srx_last();
  longint last;
  last = srx_cycle[0];
  for (int ch = 1; ch < NUM_CH; ch++) if (srx_cycle[ch] > last) last = srx_cycle[ch];
  return last;
endfunction

// a switch requested in the cycle after a self-refresh exit, idle and then with traffic queued
task automatic test_switch_after_srx();
  longint rsp_cycle;
  longint xsr_end;
  longint idle;
  longint blackout;
  longint duration;
  bit abort;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);

  // the idle run gives the script's own cycles, counted from the end of tXSR because quiesce waits for it
  enter_self_refresh();
  repeat (200) @(posedge clk);
  fork
    request_after_srx(1);
  join_none
  reg_write(REG_PWR_CTRL, 32'h0);
  fc_wait(abort, rsp_cycle);
  if (abort) tb_error("idle switch requested after SRX aborted");
  else active_sp = 1;
  $display("SRX at %0d and %0d, switch requested at %0d", srx_cycle[0], srx_cycle[1], fc_req_cycle);
  if (fc_req_cycle != srx_first() + 1) tb_error("idle switch request not taken in the cycle after SRX");
  xsr_end = srx_last() + longint'(tim_bank[0].xsr);
  idle = rsp_cycle - (xsr_end > fc_req_cycle ? xsr_end : fc_req_cycle);
  $display("idle switch after SRX: %0d cycles from the request, %0d after tXSR", rsp_cycle - fc_req_cycle, idle);
  check_active_sp(1);
  switch_to(0, duration, abort);
  if (abort) tb_error("switch back to 0 aborted");
  irq_expect(IRQ_FC_DONE, 1);

  // with traffic queued behind the self-refresh request
  prefill(34'h0020_0000, 16384);
  background(34'h0020_0000, 16384, 48);
  repeat (400) @(posedge clk);
  bg_run = 0;
  wait_done();
  enter_self_refresh();
  background(34'h0020_0000, 16384, 48);
  repeat (300) @(posedge clk);
  fork
    request_after_srx(1);
  join_none
  reg_write(REG_PWR_CTRL, 32'h0);
  measure_blackout(1, blackout, abort, 1);
  $display("SRX at %0d and %0d, switch requested at %0d", srx_cycle[0], srx_cycle[1], fc_req_cycle);
  if (abort) tb_error("switch requested after SRX under traffic aborted");
  if (fc_req_cycle != srx_first() + 1) tb_error("switch request under traffic not taken in the cycle after SRX");
  figure("switch_blackout_after_srx", blackout, idle + 64);
  repeat (400) @(posedge clk);
  switch_to(0, duration, abort);
  if (abort) tb_error("switch back to 0 under traffic aborted");
  repeat (300) @(posedge clk);
  background_stop();
  check_active_sp(0);
  irq_expect(IRQ_FC_DONE, 1);
  irq_expect(IRQ_FC_ABORT, 0);
  if (ref_model.bytes_checked == 0) tb_error("no read byte was checked");
endtask

// marked copies of the switch scripts

localparam int MARKED_BASE = 'h200;
localparam int MARKED_STEP = 'h80;
localparam int MARK_SP = 3;

// phy_init_freq changes, and the traffic commands and PREab of a measured switch
longint          freq_change_cycle[$];
int              freq_change_value[$];
logic [SP_W-1:0] init_freq_seen;
bit              switch_log_on;
longint          log_traffic[$];
longint          log_preab[$];
longint          mark_first_cycle;
bit              refresh_log_on;
longint          log_refresh[$];

always @(posedge clk) begin
  if (rst_n === 1'b1 && phy_init_freq !== init_freq_seen) begin
    freq_change_cycle.push_back(cycle);
    freq_change_value.push_back(int'(phy_init_freq));
  end
  init_freq_seen = phy_init_freq;
  if (refresh_log_on) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (phy_cmd_valid[ch] === 1'b1 && phy_cmd[ch] inside {CMD_REFAB, CMD_REFPB}) begin
        log_refresh.push_back(cycle);
      end
    end
  end
  if (switch_log_on) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (phy_cmd_valid[ch] === 1'b1) begin
        if (phy_cmd[ch] inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR}) log_traffic.push_back(cycle);
        else if (phy_cmd[ch] == CMD_PREAB) log_preab.push_back(cycle);
      end
    end
  end
end

function automatic logic [31:0] wreg_word(wreg_e register, int value);
  return {4'(OP_WREG), 4'(register), 24'(value)};
endfunction

function automatic bit has_target(logic [31:0] word);
  return word[31:28] inside {OP_POLL, OP_PHY, OP_BR, OP_CALL, OP_DJNZ};
endfunction

// Each copy sets phy_init_freq to 3 and then to its target before its first instruction, and again after every
// RELEASE. Every WREG takes exactly three cycles, so the two changes to the target set point lie the script's own
// cycles plus three apart, whatever the latency from fetch to the port.
task automatic install_marked_scripts(input bit traffic);
  for (int sp = 0; sp < NUM_SP; sp++) begin
    int src;
    int len;
    int dst;
    int new_addr[int];
    logic [31:0] out[$];
    src = entry_fc[sp];
    len = 0;
    while (len < MARKED_STEP - 8 && src + len < UC_DEPTH && image[src+len] !== 32'hf000_0000) len++;
    dst = MARKED_BASE + sp * MARKED_STEP + 2;
    for (int i = 0; i < len; i++) begin
      new_addr[src+i] = dst;
      dst += image[src+i][31:28] == OP_RELEASE ? 3 : 1;
    end
    out = '{wreg_word(WREG_PHY_SP, MARK_SP), wreg_word(WREG_PHY_SP, sp)};
    for (int i = 0; i < len; i++) begin
      logic [31:0] word;
      word = image[src+i];
      if (has_target(word) && new_addr.exists(int'(word[9:0]))) word[9:0] = 10'(new_addr[int'(word[9:0])]);
      out.push_back(word);
      if (word[31:28] == OP_RELEASE) begin
        out.push_back(wreg_word(WREG_PHY_SP, MARK_SP));
        out.push_back(wreg_word(WREG_PHY_SP, sp));
      end
    end
    reg_write(REG_CTRL, {30'd0, 1'b1, traffic});
    reg_write(REG_UC_ADDR, 32'(MARKED_BASE + sp * MARKED_STEP));
    foreach (out[i]) reg_write(REG_UC_DATA, out[i]);
  end
  reg_write(REG_CTRL, {31'd0, traffic});
  reg_write(REG_SEQ_ENTRY01, {6'd0, 10'(MARKED_BASE + MARKED_STEP), 6'd0, 10'(MARKED_BASE)});
  reg_write(REG_SEQ_ENTRY2U, {6'd0, 10'(entry_phyupd), 6'd0, 10'(MARKED_BASE + 2 * MARKED_STEP)});
endtask

// Blackout of the next switch to sp, from its QUIESCE request to its first traffic command after RELEASE, against
// its own cycles from its first instruction to its RELEASE plus 64. The QUIESCE request is taken as the later of
// its execute cycle and the last traffic command before the script's first command (its PREab), because QUIESCE
// first waits for a running tRFC or tXSR while traffic goes on.
task automatic marked_blackout(input int sp, input string name, input bit request, output bit abort,
                               output longint blackout, output longint script);
  int     first_change;
  longint marked;
  longint released;
  longint start;
  longint preab;
  longint first;
  longint rsp_cycle;
  longint limit;
  first_change = freq_change_cycle.size();
  log_traffic.delete();
  log_preab.delete();
  switch_log_on = 1;
  blackout = -1;
  script = -1;
  if (request) begin
    fork
      fc_request(sp);
    join_none
  end
  fc_wait(abort, rsp_cycle);
  if (!abort) active_sp = sp;
  limit = cycle + 3000;
  while ((log_traffic.size() == 0 || log_traffic[$] <= rsp_cycle) && cycle < limit) @(posedge clk);
  switch_log_on = 0;

  // the marks around the script body
  marked = -1;
  released = -1;
  for (int i = first_change; i + 1 < freq_change_cycle.size(); i++) begin
    if (marked < 0 && freq_change_value[i] == MARK_SP && freq_change_value[i+1] == sp) begin
      marked = freq_change_cycle[i+1];
    end else if (marked >= 0 && freq_change_value[i] == MARK_SP && freq_change_cycle[i] > marked) begin
      released = freq_change_cycle[i];
      break;
    end
  end
  if (marked < 0 || released < 0) begin
    tb_error($sformatf("%s: script marks not seen (abort %0d)", name, abort));
    return;
  end
  script = released - marked - 3;
  mark_first_cycle = marked;

  preab = -1;
  foreach (log_preab[i]) if (preab < 0 && log_preab[i] > marked) preab = log_preab[i];
  if (preab < 0) begin
    tb_error($sformatf("%s: no PREab from the script", name));
    return;
  end
  start = marked + 2;
  first = -1;
  foreach (log_traffic[i]) begin
    if (log_traffic[i] < preab && log_traffic[i] > start) start = log_traffic[i];
    if (first < 0 && log_traffic[i] > preab) first = log_traffic[i];
  end
  if (first < 0) begin
    tb_error($sformatf("%s: no traffic command after the switch", name));
    return;
  end
  if (first < released - 4) begin
    tb_error($sformatf("%s: traffic command at %0d while the script owned the buses (PREab %0d, RELEASE by %0d)", name,
                       first, preab, released - 4));
  end
  blackout = first - start;
  $display("%s: first instruction by %0d, QUIESCE request by %0d, PREab %0d, RELEASE by %0d, traffic again %0d",
           name, marked, start, preab, released - 4, first);
  figure(name, blackout, script + 64);
endtask

// debt of rank 0 of either channel, or of any rank with two ranks, as REF_STATUS gives it
task automatic worst_debt(output int debt, output logic [31:0] ref_status);
  reg_read(REG_REF_STATUS, ref_status);
  debt = -8;
  for (int k = 0; k < 4; k++) if ($signed(ref_status[4*k+:4]) > debt) debt = $signed(ref_status[4*k+:4]);
endtask

// short refresh intervals in the mode of force_per_bank, with traffic enabled afterwards
task automatic blackout_setup(input int refi, input int refi_pb);
  bring_up(0);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  if (force_per_bank) begin
    reg_write(REG_DEV, 32'h0000_1004);
    dev_cfg.ref_per_bank = 1;
  end
  tim_bank[0].refi = 16'(refi);
  tim_bank[0].refi_pb = 16'(refi_pb);
  reg_write(REG_TBANK0 + 12'h20, {tim_bank[0].refi_pb, tim_bank[0].refi});
  reg_write(REG_CTRL, 32'h1);
  install_marked_scripts(1);
endtask

// every set-point pair under traffic
task automatic test_blackout_pairs();
  int order[6] = '{1, 2, 0, 2, 1, 0};
  int from;
  longint blackout;
  longint script;
  bit abort;
  blackout_setup(2082, 260);
  prefill(34'h0020_0000, 16384);
  background(34'h0020_0000, 16384, 48);
  from = 0;
  foreach (order[i]) begin
    repeat (400) @(posedge clk);
    marked_blackout(order[i], $sformatf("switch_blackout_%0d_to_%0d", from, order[i]), 1, abort, blackout, script);
    if (abort) tb_error($sformatf("switch %0d to %0d aborted", from, order[i]));
    from = order[i];
  end
  repeat (300) @(posedge clk);
  background_stop();
  check_active_sp(0);
  irq_expect(IRQ_FC_ABORT, 0);
endtask

// read and write queues of both channels full when the switch is requested
task automatic test_blackout_full_queues();
  logic [31:0] q_status;
  longint limit;
  longint blackout;
  longint script;
  bit full;
  bit abort;
  blackout_setup(2082, 260);
  prefill(34'h0020_0000, 16384);

  // one-chunk reads and writes to many rows of bank 0 drain at one row cycle each, so the queues fill
  // Reads and writes are capped apart, so that writes waiting for the full write queues never hold reads back.
  // Ports 0 and 1 write only to channels 0 and 1, because a port's W beats keep AW order and a write to a full
  // channel would hold back its writes to the other.
  bg_run = 1;
  fork
    begin
      int reads_sent;
      int writes_sent;
      reads_sent = 0;
      writes_sent = 0;
      while (bg_run) begin
        bit write;
        int port;
        logic [AXI_ADDR_W-1:0] addr;
        fly_tb_txn t;
        write = $urandom_range(1);
        if (reads_sent - ref_model.reads_done >= 120) write = 1;
        if (writes_sent - ref_model.writes_done >= 80) write = 0;
        if (reads_sent - ref_model.reads_done < 120 || writes_sent - ref_model.writes_done < 80) begin
          port = write ? $urandom_range(NUM_CH - 1) : $urandom_range(NUM_PORTS - 1);
          addr = 34'h0100_0000 + AXI_ADDR_W'($urandom_range(255)) * 34'h8000 + AXI_ADDR_W'($urandom_range(63) * 64);
          if (write) addr[5] = 1'(port);
          else addr[5] = 1'($urandom_range(1));
          t = make(port, write, addr, 1, 4, BURST_INCR, $urandom_range(11), 0);
          send(t);
          if (write) writes_sent++;
          else reads_sent++;
        end else begin
          @(posedge clk);
        end
      end
    end
  join_none
  limit = cycle + 8000;
  do begin
    repeat (4) @(posedge clk);
    reg_read(REG_Q_STATUS, q_status);
    full = q_status[5:0] >= RDQ_DEPTH - RDQ_HP_RSV && q_status[13:8] >= RDQ_DEPTH - RDQ_HP_RSV &&
           q_status[20:16] == 5'(WRQ_DEPTH) && q_status[28:24] == 5'(WRQ_DEPTH);
  end while (!full && cycle < limit);
  $display("Q_STATUS %h when the switch is requested", q_status);
  if (!full) tb_error($sformatf("queues not full under load: Q_STATUS %h", q_status));
  marked_blackout(1, "switch_blackout_full_queues", 1, abort, blackout, script);
  if (abort) tb_error("switch with full queues aborted");
  repeat (400) @(posedge clk);
  marked_blackout(0, "switch_blackout_full_queues_back", 1, abort, blackout, script);
  background_stop();
endtask

// the script pays refresh debt, so its own cycles hold refreshes and the quiesce is counted in the blackout
task automatic test_blackout_debt();
  logic [31:0] ref_status;
  longint limit;
  longint blackout;
  longint script;
  int debt;
  int refab_before;
  bit abort;
  blackout_setup(400, 260);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 64, '1, 15);
  limit = cycle + 20000;
  do begin
    repeat (32) @(posedge clk);
    worst_debt(debt, ref_status);
  end while (debt < 2 && cycle < limit);
  $display("REF_STATUS %h when the switch is requested", ref_status[15:0]);
  if (debt < 1) tb_error($sformatf("no refresh debt built under load: REF_STATUS %h", ref_status[15:0]));
  refab_before = cmds_of(CMD_REFAB);
  marked_blackout(1, "switch_blackout_with_debt", 1, abort, blackout, script);
  if (abort) tb_error("switch with refresh debt aborted");
  if (cmds_of(CMD_REFAB) == refab_before) tb_error("no REFab during the switch that had debt to pay");
  repeat (400) @(posedge clk);
  marked_blackout(0, "switch_blackout_with_debt_back", 1, abort, blackout, script);
  background_stop();
  irq_expect(IRQ_REF_OVERDUE, 0);
endtask

// the switch is requested at the highest debt that load builds, in the mode of force_per_bank
task automatic test_blackout_max_debt();
  logic [31:0] ref_status;
  longint limit;
  longint blackout;
  longint script;
  int debt;
  bit abort;
  blackout_setup(400, 50);
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 64, '1, 15);
  limit = cycle + 20000;
  do begin
    repeat (32) @(posedge clk);
    worst_debt(debt, ref_status);
  end while (debt < 7 && cycle < limit);
  $display("REF_STATUS %h when the switch is requested", ref_status[15:0]);
  if (debt < 7) tb_error($sformatf("refresh debt reached only %h under load", ref_status[15:0]));
  marked_blackout(1, force_per_bank ? "switch_blackout_max_debt_pb" : "switch_blackout_max_debt", 1, abort, blackout,
                  script);
  if (abort) tb_error("switch at the highest refresh debt aborted");
  repeat (400) @(posedge clk);
  marked_blackout(0, force_per_bank ? "switch_blackout_max_debt_pb_back" : "switch_blackout_max_debt_back", 1, abort,
                  blackout, script);
  background_stop();
  irq_expect(IRQ_REF_OVERDUE, 0);
endtask

// the switch is requested in the cycle after a refresh, REFab or REFpb by force_per_bank
task automatic test_blackout_after_ref();
  longint seen;
  longint blackout;
  longint script;
  bit abort;
  blackout_setup(400, 260);
  prefill(34'h0020_0000, 16384);
  background(34'h0020_0000, 16384, 48);
  for (int round = 0; round < 2; round++) begin
    repeat (300) @(posedge clk);
    seen = force_per_bank ? refpb_cycle : refab_cycle;
    while ((force_per_bank ? refpb_cycle : refab_cycle) == seen) @(posedge clk);
    marked_blackout(round == 0 ? 1 : 0, $sformatf("switch_blackout_after_%s_%0d", force_per_bank ? "refpb" : "refab",
                                                  round), 1, abort, blackout, script);
    if (abort) tb_error("switch after a refresh aborted");
  end
  background_stop();
endtask

// the switch is requested in the cycle after a self-refresh exit, with traffic queued behind it
task automatic test_blackout_after_srx();
  longint blackout;
  longint script;
  bit abort;
  blackout_setup(2082, 260);
  prefill(34'h0020_0000, 16384);
  enter_self_refresh();
  background(34'h0020_0000, 16384, 48);
  repeat (300) @(posedge clk);
  fork
    request_after_srx(1);
  join_none
  reg_write(REG_PWR_CTRL, 32'h0);
  marked_blackout(1, "switch_blackout_after_srx", 0, abort, blackout, script);
  if (abort) tb_error("switch after a self-refresh exit aborted");
  if (fc_req_cycle != srx_first() + 1) tb_error("switch request not taken in the cycle after SRX");
  repeat (400) @(posedge clk);
  marked_blackout(0, "switch_blackout_after_srx_back", 1, abort, blackout, script);
  background_stop();
endtask

// A switch whose script faults after its swap mark is answered with the fault response, and a second request
// waits for a software-started recovery script and is then answered by its own switch. via_reg sends both
// requests through SEQ_CTRL.FC_REQ instead of the request port.
task automatic test_fault_after_swap_rsp(input bit via_reg);
  logic [31:0] words[$];
  logic [31:0] status;
  longint rsp_cycle;
  longint traffic_before;
  longint recovery_cycle;
  longint limit;
  bit abort;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  prefill(34'h0020_0000, 4096);

  // fault script at 0x200 for set point 1, recovery at 0x220
  words = '{uc_word(OP_QUIESCE), uc_cmd(CMD_PREAB), uc_cmd(CMD_MRW, SWAP_TARGET, 13, 8'h40), 32'hc000_0000};
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_UC_ADDR, 32'h200);
  foreach (words[i]) reg_write(REG_UC_DATA, words[i]);
  words = '{uc_cmd(CMD_MRW, SWAP_ORIGIN, 13, 8'h00), uc_word(OP_RELEASE), uc_word(OP_END)};
  reg_write(REG_UC_ADDR, 32'h220);
  foreach (words[i]) reg_write(REG_UC_DATA, words[i]);
  reg_write(REG_SEQ_ENTRY01, {6'd0, 10'h200, 6'd0, 10'(entry_fc[0])});
  reg_write(REG_SEQ_START, 32'h220);
  reg_write(REG_CTRL, 32'h1);

  background(34'h0020_0000, 4096, 24);
  repeat (200) @(posedge clk);
  if (via_reg) reg_write(REG_SEQ_CTRL, {28'd0, 2'd1, 2'b10});
  else fc_request(1);

  // the faulting switch is answered with the fault response, and the status names the word and the swap mark
  fc_wait(abort, rsp_cycle, 2000);
  if (rsp_cycle < 0) begin
    tb_error("no response to a switch that faulted after its swap mark");
  end else if (!fc_last_fault || !abort) begin
    tb_error($sformatf("switch that faulted after its swap mark answered with abort %0d fault %0d", abort,
                       fc_last_fault));
  end
  reg_read(REG_STATUS, status);
  if (!status[3]) tb_error("sequencer not halted after the illegal word");
  if (!status[4]) tb_error("sequencer gave up the buses after a fault behind a swap mark");
  if (status[25:16] != 10'h203) tb_error($sformatf("SEQ_PC %h after the fault, expected the faulting word 203",
                                                   status[25:16]));
  if (status[1:0] != 2'd1) tb_error($sformatf("ACTIVE_SP %0d after the fault, expected 1 from the swap mark",
                                              status[1:0]));
  irq_expect(IRQ_SEQ_FAULT, 1);
  irq_expect(IRQ_FC_ABORT, 1);
  irq_expect(IRQ_FC_DONE, 0);
  irq_consistent();

  // a second request waits while the buses are held
  if (via_reg) begin
    reg_write(REG_SEQ_CTRL, {28'd0, 2'd2, 2'b10});
  end else begin
    fork
      fc_request(2);
    join_none
  end
  traffic_before = last_traffic_cycle;
  repeat (300) @(posedge clk);
  if (fc_rsp_abort_q.size() != 0) tb_error("second switch answered while the buses were held after a fault");
  if (last_traffic_cycle != traffic_before) tb_error("traffic issued while the faulted sequencer held the buses");
  reg_read(REG_STATUS, status);
  if (!status[3] || !status[4]) tb_error($sformatf("second switch dispatched while the buses were held: STATUS %h",
                                                    status));

  // the recovery script returns to the origin, and then the waiting switch runs
  recovery_cycle = cycle;
  reg_write(REG_SEQ_CTRL, 32'h1);
  fc_wait(abort, rsp_cycle, 5000);
  if (rsp_cycle < 0) begin
    tb_error("waiting switch not answered after the recovery script");
  end else begin
    if (abort || fc_last_fault) tb_error($sformatf("waiting switch answered with abort %0d fault %0d", abort,
                                                   fc_last_fault));
    if (rsp_cycle < recovery_cycle) tb_error("waiting switch answered before the recovery script");
    if (!abort) active_sp = 2;
  end
  check_active_sp(2);
  irq_expect(IRQ_FC_DONE, 1);
  irq_expect(IRQ_FC_ABORT, 0);
  irq_expect(IRQ_SEQ_FAULT, 0);
  irq_consistent();
  reg_read(REG_STATUS, status);
  if (status[3] || status[4]) tb_error($sformatf("sequencer halted or holding the buses after the recovery: STATUS %h",
                                                 status));
  repeat (300) @(posedge clk);
  background_stop();
  switch_to(0, rsp_cycle, abort);
  if (abort) tb_error("switch back to 0 after the recovery aborted");
  check_active_sp(0);
endtask
