// microcode words by field

function automatic logic [31:0] cov_cmd(cmd_e code, int channels = 3, int ranks = 3, int swap = 0, int bank = 0,
                                        int ma = 0, int op = 0);
  return {4'(OP_CMD), 4'(code), 2'(channels), 2'(ranks), 2'(swap), 3'(bank), 6'(ma), 1'b0, 8'(op)};
endfunction

function automatic logic [31:0] cov_poll(int source, int mask, int value, int handler);
  return {4'(OP_POLL), 2'(source), 8'(mask), 8'(value), 10'(handler)};
endfunction

function automatic logic [31:0] cov_phy(int handshake, int sp_select, int handler);
  return {4'(OP_PHY), 2'(handshake), 2'(sp_select), 14'd0, 10'(handler)};
endfunction

function automatic logic [31:0] cov_wreg(int register, int value);
  return {4'(OP_WREG), 4'(register), 24'(value)};
endfunction

localparam logic [31:0] COV_WAIT0 = 32'h2000_0000;
localparam logic [31:0] COV_END = 32'h0000_0000;
localparam logic [31:0] COV_ILLEGAL = 32'he000_0000;
localparam int COV_SCRIPTS = 'h200;
localparam int COV_IDLE = 'h3f0;

// load a script with CFG_HOLD set, keeping TRAFFIC_EN as it was
task automatic cov_load(input int entry, input logic [31:0] words[$]);
  logic [31:0] ctrl;
  reg_read(REG_CTRL, ctrl);
  reg_write(REG_CTRL, ctrl | 32'h2);
  reg_write(REG_UC_ADDR, 32'(entry));
  foreach (words[i]) reg_write(REG_UC_DATA, words[i]);
  reg_write(REG_CTRL, ctrl & ~32'h2);
endtask

task automatic cov_start(input int entry);
  reg_write(REG_SEQ_START, 32'(entry));
  reg_write(REG_SEQ_CTRL, 32'h1);
endtask

// a sequencer halt is read back, then an empty script clears it
task automatic cov_expect_halt(input string what, input bit keeps_buses);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (!status[3]) tb_error($sformatf("%s: sequencer not halted (STATUS %h)", what, status));
  if (status[4] != keeps_buses) tb_error($sformatf("%s: SEQ_OWNS_BUS %0d, expected %0d", what, status[4], keeps_buses));
  irq_expect(IRQ_SEQ_FAULT, 1);
endtask

task automatic cov_recover();
  cov_start(COV_IDLE);
  wait_seq_idle(4000);
endtask

// active timing bank rewritten with traffic stopped, mirrored for the models
task automatic cov_write_bank0(input timing_t t);
  logic [TBANK_WORDS-1:0][31:0] words;
  logic [31:0] ctrl;
  wait_done();

  // queued writes issue and idle rows close first, because the scheduler's timing assertions restart with no
  // open row when the active bank changes
  repeat (300) @(posedge clk);
  reg_read(REG_CTRL, ctrl);
  reg_write(REG_CTRL, ctrl & ~32'h1);
  words = tbank_words(t);
  for (int w = 0; w < TBANK_WORDS; w++) reg_write(REG_TBANK0 + APB_ADDR_W'(4 * w), words[w]);
  tim_bank[0] = t;
  reg_write(REG_CTRL, ctrl);
endtask

// two ranks told apart by address bit 15, as in the mode tests
task automatic cov_two_ranks(input bit byte_mode, input bit per_bank);
  reg_write(REG_DEV, {19'd0, 5'd16, 5'd0, per_bank, byte_mode, 1'b1});
  dev_cfg.byte_mode = byte_mode;
  dev_cfg.ref_per_bank = per_bank;
  reg_write(REG_CAPACITY, 32'h0000_1000);
  reg_write(REG_MAP1, {2'd0, 5'd16, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11});
  reg_write(REG_MAP2, {2'd0, 5'd22, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17});
  reg_write(REG_MAP3, {2'd0, 5'd28, 5'd27, 5'd26, 5'd25, 5'd24, 5'd23});
  reg_write(REG_MAP4, {7'd0, 5'd0, 5'd10, 5'd9, 5'd8, 5'd7});
endtask

task automatic cov_debt(input int ch, input int rank, output int debt);
  logic [31:0] status;
  reg_read(REG_REF_STATUS, status);
  debt = int'($signed(status[4*(ch*NUM_RANKS+rank)+:4]));
endtask

// every burst kind, size and length class from every port in both directions, every ID, both classes
task automatic test_cover_bursts();
  logic [1:0] kinds[3] = '{BURST_FIXED, BURST_INCR, BURST_WRAP};
  int lens[4] = '{0, 2, 7, 31};
  logic [AXI_ADDR_W-1:0] a;
  int n;
  bring_up();
  prefill(34'h0010_0000, 16384);
  n = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int write = 0; write < 2; write++) begin
      foreach (kinds[k]) begin
        for (int size = 0; size <= 4; size++) begin
          int len;
          len = kinds[k] == BURST_WRAP ? (2 << (size % 4)) - 1 : lens[(size + p) % 4];
          if (kinds[k] == BURST_FIXED && len > 7) len = 7;
          a = 34'h0010_0000 + AXI_ADDR_W'((n * 512) % 16384);
          send(make(p, write, a, len, size, kinds[k], (n + p) % 16));
          n++;
        end
      end
    end
    wait_done();
    for (int id = 0; id < 16; id++) begin
      a = 34'h0010_0000 + AXI_ADDR_W'(id * 64);
      send(make(p, 0, a, 1, 4, BURST_INCR, id, id % 2 ? 15 : 0));
      send(make(p, 1, a + 34'h2000, 1, 4, BURST_INCR, id));
    end
    wait_done();
  end
  for (int len = 0; len < 64; len += 9) begin
    send(make(len % NUM_PORTS, 0, 34'h0010_0000 + AXI_ADDR_W'(len * 32), len));
    send(make(len % NUM_PORTS, 1, 34'h0010_2000 + AXI_ADDR_W'(len * 32), len));
  end
  wait_done();

  // error cases against a 64 MiB capacity, each in both directions
  reg_write(REG_CAPACITY, 32'h0000_0040);
  for (int write = 0; write < 2; write++) begin
    int p;
    p = write;
    send(make(p, write, 34'h0400_0000, 1));
    send(make(p, write, 34'h03ff_fff0, 1));
    send(make(p, write, 34'h0010_0100, 3, 4, BURST_FIXED));
    send(make(p, write, 34'h0010_0200, 1, 4, 2'd3));
    send(make(p, write, 34'h0010_0300, 0, 5));
    send(make(p, write, 34'h0010_0400, 2, 4, BURST_WRAP));
    send(make(p, write, 34'h0010_0410, 3, 5, BURST_WRAP));
    send(make(p, write, 34'h0010_0508, 3, 4, BURST_WRAP));
    send(make(p, write, 34'h0400_0100, 1, 4, BURST_FIXED));
    send(make(p, write, 34'h03ff_ff00, 3, 4, BURST_WRAP, 1));
    wait_done();
  end

  // incr bursts across a 4 KB boundary, to pages this test never reads back
  send(make(0, 0, 34'h0030_0fe0, 3));
  send(make(1, 1, 34'h0031_0fc0, 7));
  send(make(2, 0, 34'h03ff_ffc0, 7));
  send(make(2, 1, 34'h03ff_ffe0, 3));
  wait_done();
  reg_write(REG_CAPACITY, 32'h0000_0800);
endtask

// forwarding, waits on partial and older writes and same-cycle entry, with traffic held off
task automatic test_cover_order();
  fly_tb_txn w;
  fly_tb_txn reads[$];
  logic [AXI_ADDR_W-1:0] base;
  bring_up();
  base = 34'h0050_0000;
  prefill(base, 8192);

  reg_write(REG_CTRL, 32'h0);

  // full write then two reads: both forwarded from it
  w = make(0, 1, base, 1);
  send(w);
  wait_txn(w);
  reads.push_back(make(1, 0, base, 1));
  reads.push_back(make(2, 0, base, 1));
  foreach (reads[i]) send(reads[i]);

  // partial write then a read that waits for it
  w = make(0, 1, base + 34'h100, 1);
  w.fill(1);
  send(w);
  wait_txn(w);
  send(make(1, 0, base + 34'h100, 1));

  // read then write of one chunk, two writes of one chunk, and a write superseded while queued
  send(make(1, 0, base + 34'h200, 1));
  repeat (20) @(posedge clk);
  send(make(0, 1, base + 34'h200, 1));
  w = make(0, 1, base + 34'h300, 1);
  send(w);
  wait_txn(w);
  w = make(2, 1, base + 34'h300, 1);
  w.fill(1);
  send(w);
  wait_txn(w);
  repeat (50) @(posedge clk);
  if (reads[0].done || reads[1].done) begin
    // forwarding needs no dram access, so this is allowed, but the queue is then not held as intended
    $display("cover_order: forwarded reads completed with traffic disabled");
  end
  reg_write(REG_CTRL, 32'h1);
  wait_done();

  // a write and a read of one chunk offered in one cycle, at small offsets
  for (int gap = 0; gap < 4; gap++) begin
    fly_tb_txn r;
    w = make(0, 1, base + 34'h1000 + AXI_ADDR_W'(gap * 64), 1);
    r = make(1, 0, base + 34'h1000 + AXI_ADDR_W'(gap * 64), 1);
    r.delay = gap;
    send(w);
    send(r);
    wait_done();
  end

  // a read offered at every cycle around the issue of a full write of its chunk
  for (int gap = 0; gap < 40; gap++) begin
    w = make(0, 1, base + 34'h1400 + AXI_ADDR_W'(gap * 64), 1);
    send(w);
    wait_txn(w);
    repeat (gap) @(posedge clk);
    send(make(1, 0, base + 34'h1400 + AXI_ADDR_W'(gap * 64), 1));
    wait_done();
  end
endtask

// read/write turns by the high watermark, by an empty queue and by a high-priority read
task automatic test_cover_turns();
  fly_tb_txn w;
  logic [AXI_ADDR_W-1:0] base;
  bring_up();
  base = 34'h0080_0000;

  // reads to one bank of channel 0, each in its own row, then a run of writes to other banks
  for (int n = 0; n < 16; n++) send(make(n % NUM_PORTS, 0, base + AXI_ADDR_W'(n << 15), 0));
  repeat (30) @(posedge clk);
  for (int n = 0; n < 15; n++) send(make(n % NUM_PORTS, 1, base + AXI_ADDR_W'(n << 15) + 34'h1000, 1));
  wait_done();

  // slow writes to one bank of channel 0, then a high-priority read once they are queued
  for (int n = 0; n < 15; n++) begin
    w = make(n % NUM_PORTS, 1, base + AXI_ADDR_W'(n << 15) + 34'h2000, 1);
    send(w);
  end
  wait_txn(w);
  send(make(2, 0, base + 34'h4000, 1, 4, BURST_INCR, 5, 15));
  wait_done();

  // a lone read and a lone write
  send(make(0, 0, base + 34'h6000, 1));
  wait_done();
  send(make(0, 1, base + 34'h6000, 1));
  wait_done();
  send(make(0, 0, base + 34'h6040, 1));
  wait_done();
endtask

// two ranks in byte mode: every command on both channels and ranks, and each timing field at its limit
task automatic test_cover_timing_byte();
  timing_t slow;
  logic [31:0] script[$];
  logic [31:0] status;
  longint duration;
  bit abort;
  int entry;
  cov_two_ranks(1, 0);
  bring_up(0);
  reg_write(REG_REF, 32'h0004_0028);
  reg_write(REG_PWR, 32'h0000_0020);
  reg_write(REG_CTRL, 32'h1);
  prefill(34'h0040_0000, 65536);
  set_pacing(80, 80, 80);
  background(34'h0040_0000, 65536, 48);
  repeat (3000) @(posedge clk);
  background_stop();

  // script commands, each held by the field named beside it
  entry = COV_SCRIPTS;
  script = '{uc_word(OP_QUIESCE),
             cov_cmd(CMD_PREAB),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_MRR, 3, 2, 0, 0, 4),
             cov_cmd(CMD_MRW, 3, 2, 0, 0, 12, 'h4d),
             cov_cmd(CMD_MPC, 3, 3, 0, 0, 0, 'h4f),
             cov_cmd(CMD_MPC, 3, 3, 0, 0, 0, 'h51),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_REFAB),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_PDE),
             cov_cmd(CMD_PDX),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_SRE),
             cov_cmd(CMD_SRX),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_REFPB, 3, 1, 0, 0),
             cov_cmd(CMD_REFPB, 3, 1, 0, 1),
             cov_cmd(CMD_ACT, 3, 1, 0, 3),
             cov_cmd(CMD_ACT, 3, 1, 0, 0),
             cov_cmd(CMD_PREAB),
             uc_word(OP_RELEASE),
             COV_END};
  cov_load(entry, script);
  cov_start(entry);
  wait_seq_idle(20000);
  reg_read(REG_STATUS, status);
  if (status[4]) tb_error("buses still held after the script");

  // a switch brings PREab, REFab and MRW under traffic, in byte mode
  background(34'h0040_0000, 65536, 48);
  repeat (500) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h2);
  repeat (1500) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h0);
  repeat (500) @(posedge clk);
  switch_to(1, duration, abort);
  if (abort) tb_error("switch to 1 aborted");
  repeat (800) @(posedge clk);
  switch_to(0, duration, abort);
  if (abort) tb_error("switch to 0 aborted");
  repeat (500) @(posedge clk);
  background_stop();
  if (cmd_count[0][CMD_SRE] == 0 || cmd_count[0][CMD_PDE] == 0) tb_error("no SRE or PDE seen");

  // power-down off first, and the ranks woken by the next MR4 polls, because the scheduler's timing assertions
  // restart with every rank awake when the active bank changes
  reg_write(REG_PWR, 32'h0);
  repeat (400) @(posedge clk);

  // fields that the scheduler and scripts otherwise never wait for, made long enough to hold the command back
  slow = profile(0);
  slow.ras = 8'd40;
  slow.rc = 8'd60;
  slow.rtp = 8'd35;
  slow.wtp = 8'd45;
  slow.pbr2act = 8'd30;
  slow.xp = 8'd24;
  slow.cke = 8'd24;
  slow.mrw = 8'd24;
  cov_write_bank0(slow);
  for (int round = 0; round < 8; round++) begin
    for (int n = 0; n < 8; n++) begin
      send(make(n % NUM_PORTS, round == 7 ? n % 2 : round % 2, 34'h0040_0000 + AXI_ADDR_W'((round * 8 + n) << 16), 1));
    end
    wait_done();
  end
  script = '{uc_word(OP_QUIESCE),
             cov_cmd(CMD_PREAB),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_PDE),
             cov_cmd(CMD_PDX),
             cov_cmd(CMD_MRW, 3, 3, 0, 0, 12, 'h4d),
             cov_cmd(CMD_REFPB, 3, 1, 0, 0),
             cov_cmd(CMD_ACT, 3, 1, 0, 1),
             cov_cmd(CMD_PRE, 3, 1, 0, 1),
             cov_cmd(CMD_ACT, 3, 1, 0, 1),
             cov_cmd(CMD_PREAB),
             uc_word(OP_RELEASE),
             COV_END};
  cov_load(entry + 'h20, script);
  cov_start(entry + 'h20);
  wait_seq_idle(20000);
  cov_write_bank0(profile(0));
endtask

// the latency fields at their limits, with writes and reads checked
task automatic test_cover_latency(input int rddata_en, input int wrlat);
  timing_t t;
  bring_up();
  prefill(34'h0060_0000, 4096);
  t = profile(0);
  t.rddata_en = 8'(rddata_en);
  t.wrlat = 8'(wrlat);
  cov_write_bank0(t);
  for (int n = 0; n < 8; n++) begin
    send(make(n % NUM_PORTS, 1, 34'h0060_0000 + AXI_ADDR_W'(n * 256), 1));
    send(make((n + 1) % NUM_PORTS, 0, 34'h0060_0800 + AXI_ADDR_W'(n * 256), 7));
  end
  wait_done();
  for (int n = 0; n < 8; n++) send(make(n % NUM_PORTS, 0, 34'h0060_0000 + AXI_ADDR_W'(n * 256), 7));
  wait_done();
  cov_write_bank0(profile(0));
endtask

// every refused access, each checked to change nothing
task automatic test_cover_apb();
  logic [31:0] data;
  logic [31:0] uc_address;
  bit err;
  bring_up();
  reg_write(REG_UC_ADDR, 32'h155);

  apb_access(0, 12'h00c, '0, data, err);
  if (!err) tb_error("read of an unmapped address: no PSLVERR");
  reg_write_expect(12'h00c, 32'h1, 1);
  apb_access(0, 12'h002, '0, data, err);
  if (!err) tb_error("unaligned read: no PSLVERR");
  reg_write_expect(REG_SCHED0 + 12'h1, 32'h0, 1);
  reg_check(REG_SCHED0, 32'h040c_0100);
  reg_write_expect(REG_STATUS, 32'h0, 1);
  reg_write_expect(REG_TBANK0 + 12'h1c, 32'h0, 1);
  reg_check(REG_TBANK0 + 12'h1c, tbank_words(profile(0))[7]);
  reg_write_expect(REG_TBANK0 + REG_TBANK_STEP, 32'h0, 1);
  reg_check(REG_TBANK0 + REG_TBANK_STEP, tbank_words(profile(1))[0]);

  // microcode port without CFG_HOLD, the refused read with its wait state
  reg_write_expect(REG_UC_DATA, 32'h0, 1);
  apb_access(0, REG_UC_DATA, '0, data, err);
  if (!err || apb_waits != 1) tb_error($sformatf("refused UC_DATA read: pslverr %0d after %0d wait states", err,
                                                 apb_waits));
  reg_check(REG_UC_ADDR, 32'h155);

  // the same while a script runs under CFG_HOLD
  cov_load(COV_SCRIPTS, '{uc_word(OP_WAIT, 3000), COV_END});
  cov_start(COV_SCRIPTS);
  repeat (20) @(posedge clk);
  reg_write(REG_CTRL, 32'h3);
  reg_read(REG_UC_ADDR, uc_address);
  reg_write_expect(REG_UC_DATA, 32'h0, 1);
  apb_access(0, REG_UC_DATA, '0, data, err);
  if (!err || apb_waits != 1) tb_error($sformatf("UC_DATA read while running: pslverr %0d after %0d wait states", err,
                                                 apb_waits));
  reg_write_expect(REG_TBANK0 + 2 * REG_TBANK_STEP + 12'h4, 32'h0, 1);
  reg_check(REG_TBANK0 + 2 * REG_TBANK_STEP + 12'h4, tbank_words(profile(2))[1]);
  reg_write(REG_CTRL, 32'h1);
  wait_seq_idle(8000);
  reg_check(REG_UC_ADDR, uc_address);
endtask

// a switch to every set point from every other, and every response case from both sources
task automatic test_cover_switch();
  int order[7] = '{1, 2, 0, 2, 1, 0, 0};
  longint duration;
  bit abort;
  logic [31:0] status;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  cov_load(COV_IDLE, '{COV_END});
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 24);
  for (int i = 0; i < 6; i++) begin
    switch_to(order[i], duration, abort, i % 2);
    if (abort) tb_error($sformatf("switch to %0d aborted", order[i]));
    check_active_sp(order[i]);
    irq_expect(IRQ_FC_DONE, 1);
  end
  for (int via_reg = 0; via_reg < 2; via_reg++) begin
    switch_to(0, duration, abort, via_reg);
    if (abort) tb_error("switch to the active set point aborted");
    irq_expect(IRQ_FC_DONE, 1);
    switch_to(3, duration, abort, via_reg);
    if (!abort) tb_error("switch to set point 3 not aborted");
    irq_expect(IRQ_FC_ABORT, 1);
    check_active_sp(0);
  end
  background_stop();

  // the boot script refuses a switch while a rank is in self-refresh, with END ABORT = 1
  for (int via_reg = 0; via_reg < 2; via_reg++) begin
    enter_self_refresh();
    switch_to(1, duration, abort, via_reg);
    if (!abort) tb_error("switch with a rank in self-refresh not aborted");
    irq_expect(IRQ_FC_ABORT, 1);
    irq_expect(IRQ_SEQ_FAULT, 0);
    reg_write(REG_PWR_CTRL, 32'h0);
    check_active_sp(0);
    repeat (400) @(posedge clk);
  end

  // a phy that never answers: timeout, abort to the origin
  phy_knobs.init_no_answer = 1;
  switch_to(2, duration, abort);
  phy_knobs.init_no_answer = 0;
  if (!abort) tb_error("switch with a silent phy not aborted");
  check_active_sp(0);
  irq_expect(IRQ_FC_ABORT, 1);

  // a script that faults before any swap releases the buses and answers with an abort and a fault
  cov_load(COV_SCRIPTS, '{uc_word(OP_QUIESCE), COV_WAIT0, COV_ILLEGAL});
  reg_write(REG_SEQ_ENTRY2U, {6'd0, 10'(entry_phyupd), 6'd0, 10'(COV_SCRIPTS)});
  for (int via_reg = 0; via_reg < 2; via_reg++) begin
    switch_to(2, duration, abort, via_reg);
    if (!abort || !fc_last_fault) tb_error($sformatf("switch whose script faults: abort %0d fault %0d", abort,
                                                     fc_last_fault));
    irq_expect(IRQ_FC_ABORT, 1);
    cov_expect_halt("switch script fault", 0);
    check_active_sp(0);
    cov_recover();
  end

  // a fault after the swap mark keeps the buses, with the target active; the recovery swaps back and waits
  // before it releases, because the clock never left the origin
  cov_load(COV_SCRIPTS + 'h10, '{uc_word(OP_QUIESCE), cov_cmd(CMD_PREAB), cov_cmd(CMD_PREAB, 3, 1, 1), COV_ILLEGAL});
  cov_load(COV_SCRIPTS + 'h20, '{cov_cmd(CMD_PREAB, 3, 1, 2), uc_word(OP_WAIT, 100), uc_word(OP_RELEASE), COV_END});
  reg_write(REG_SEQ_ENTRY2U, {6'd0, 10'(entry_phyupd), 6'd0, 10'(COV_SCRIPTS + 'h10)});
  for (int via_reg = 0; via_reg < 2; via_reg++) begin
    switch_to(2, duration, abort, via_reg);
    if (!abort || !fc_last_fault) tb_error($sformatf("fault after the swap mark: abort %0d fault %0d", abort,
                                                     fc_last_fault));
    reg_read(REG_STATUS, status);
    if (status[1:0] != 2'd2 || !status[3] || !status[4]) tb_error($sformatf("after the fault: STATUS %h", status));
    irq_expect(IRQ_FC_ABORT, 1);
    irq_expect(IRQ_SEQ_FAULT, 1);
    cov_start(COV_SCRIPTS + 'h20);
    wait_seq_idle(4000);
    check_active_sp(0);
  end
  reg_write(REG_SEQ_ENTRY2U, {6'd0, 10'(entry_phyupd), 6'd0, 10'(entry_fc[2])});
  switch_to(2, duration, abort);
  if (abort) tb_error("switch after the recovery aborted");
  switch_to(0, duration, abort);
  send(make(0, 0, 34'h0020_0000, 7));
  wait_done();
endtask

// every illegal instruction, merged and concurrent events, polls on an mrr result and a withdrawn phy update
task automatic test_cover_seq();
  logic [31:0] bad[$];
  logic [31:0] status;
  logic [31:0] result;
  int mrw_before[NUM_CH];
  int entry;
  longint start;
  cov_two_ranks(0, 0);
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  cov_load(COV_IDLE, '{COV_END});

  // each word between harmless waits, the buses taken first
  bad = '{COV_ILLEGAL, cov_cmd(CMD_NOP), cov_cmd(CMD_RD, 3, 1), cov_cmd(CMD_WR, 3, 1), cov_cmd(CMD_MWR, 3, 1),
          cov_cmd(CMD_MRR, 3, 3, 0, 0, 4), cov_cmd(CMD_MRW, 0, 1, 0, 0, 12, 'h4d),
          cov_cmd(CMD_MRW, 3, 0, 0, 0, 12, 'h4d), cov_cmd(CMD_MRR, 3, 1, 3, 0, 4), cov_phy(3, 0, 0),
          cov_phy(1, 2, 0), cov_wreg(5, 0), {4'(OP_BR), 4'd8, 24'd0}, {4'(OP_DJNZ), 4'd2, 24'd0}};
  foreach (bad[i]) begin
    entry = COV_SCRIPTS + 8 * i;
    cov_load(entry, '{uc_word(OP_QUIESCE), COV_WAIT0, bad[i], COV_WAIT0, uc_word(OP_RELEASE), COV_END});
    cov_start(entry);
    repeat (150) @(posedge clk);
    cov_expect_halt($sformatf("word %h", bad[i]), 0);
    cov_recover();
  end

  // a command without the buses, a call too deep, a return with an empty stack, a fetch past the end
  entry = COV_SCRIPTS + 'h80;
  cov_load(entry, '{COV_WAIT0, cov_cmd(CMD_MRW, 3, 1, 0, 0, 12, 'h4d), COV_WAIT0, COV_END});
  cov_load(entry + 8, '{uc_word(OP_CALL, entry + 8)});
  cov_load(entry + 16, '{COV_WAIT0, uc_word(OP_RET), COV_WAIT0, COV_END});
  cov_load(UC_DEPTH - 4, '{COV_WAIT0, COV_WAIT0, COV_WAIT0, COV_WAIT0});
  for (int k = 0; k < 4; k++) begin
    cov_start(k < 3 ? entry + 8 * k : UC_DEPTH - 4);
    repeat (150) @(posedge clk);
    cov_expect_halt($sformatf("case %0d", k), 0);
    cov_recover();
  end

  // four events pending under CFG_HOLD, with START and FC_REQ each written twice
  cov_load(COV_SCRIPTS + 'ha0, '{uc_word(OP_QUIESCE), cov_cmd(CMD_MRW, 3, 1, 0, 0, 12, 'h4d), uc_word(OP_RELEASE),
                                 COV_END});
  mrw_before = '{cmd_count[0][CMD_MRW], cmd_count[1][CMD_MRW]};
  reg_write(REG_SEQ_START, 32'(COV_SCRIPTS + 'ha0));
  reg_write(REG_CTRL, 32'h3);
  reg_write(REG_SEQ_CTRL, 32'h1);
  reg_write(REG_SEQ_CTRL, 32'h1);
  reg_write(REG_SEQ_CTRL, {28'd0, 2'd1, 2'b10});
  reg_write(REG_SEQ_CTRL, {28'd0, 2'd0, 2'b10});
  fc_request(0);
  repeat (50) @(posedge clk);
  if (fc_rsp_abort_q.size() != 0) tb_error("event dispatched while CFG_HOLD was set");
  reg_write(REG_CTRL, 32'h1);
  repeat (400) @(posedge clk);
  wait_seq_idle(4000);
  if (fc_rsp_abort_q.size() != 2) tb_error($sformatf("%0d responses to two pending switches", fc_rsp_abort_q.size()));
  foreach (fc_rsp_abort_q[i]) if (fc_rsp_abort_q[i]) tb_error("switch to the active set point aborted");
  fc_rsp_abort_q.delete();
  fc_rsp_cycle_q.delete();
  for (int ch = 0; ch < NUM_CH; ch++) begin
    if (cmd_count[ch][CMD_MRW] - mrw_before[ch] != 1) begin
      tb_error($sformatf("ch%0d: %0d MRW from a START written twice", ch, cmd_count[ch][CMD_MRW] - mrw_before[ch]));
    end
  end
  check_active_sp(0);
  irq_expect(IRQ_FC_DONE, 1);

  // polls on the ch0 result before and after the script's own MRR; only the second may match the new value
  mr4_code[0] = {8'h05, 8'h05};
  entry = COV_SCRIPTS + 'hb0;
  cov_load(entry, '{uc_word(OP_QUIESCE), cov_wreg(WREG_TIMEOUT, 200), cov_poll(0, 'h07, 'h05, entry + 3),
                    cov_cmd(CMD_MRR, 1, 1, 0, 0, 4), cov_poll(0, 'h07, 'h06, entry + 5),
                    cov_poll(0, 'h07, 'h05, entry + 8), uc_word(OP_RELEASE), COV_END, COV_ILLEGAL});
  cov_start(entry);
  start = cycle;
  do begin
    reg_read(REG_STATUS, status);
  end while (!status[2] && !status[3] && cycle - start < 4000);
  if (status[3]) tb_error("poll after the script's MRR did not match its value");
  if (cycle - start < 400) tb_error($sformatf("script with two timed-out polls ended after %0d cycles", cycle - start));
  reg_read(REG_SEQ_RESULT, result);
  if (result[2:0] != 3'd5) tb_error($sformatf("SEQ_RESULT %h after an MRR of MR4 code 5", result));
  mr4_code[0] = {8'h03, 8'h03};

  // a phy update whose request falls before the script acknowledges it completes without phy_phyupd_ack
  phy_knobs.phyupd_request = 1;
  start = cycle;
  while (phy_phyupd_req !== 1'b1 && cycle - start < 200) @(posedge clk);
  repeat (2) @(posedge clk);
  tb_top.phyupd_withdraw <= 1'b1;
  repeat (20) @(posedge clk);
  wait_seq_idle(4000);
  if (phy_phyupd_ack !== 1'b0) tb_error("phy_phyupd_ack raised for a request that had fallen");
  @(posedge clk);
  tb_top.phyupd_withdraw <= 1'b0;
  start = cycle;
  while (phy_phyupd_ack !== 1'b1 && cycle - start < 2000) @(posedge clk);
  if (phy_phyupd_ack !== 1'b1) tb_error("no acknowledge for the phy update requested again");
  phy_knobs.phyupd_request = 0;
  repeat (100) @(posedge clk);
  wait_seq_idle(4000);
  send(make(0, 0, 34'h0020_0000, 7));
  wait_done();
endtask

// all-bank refresh: postpone, pull-in, forced refresh, mr4 changes and derating, power-down and self-refresh
task automatic test_cover_refresh_ab();
  timing_t t;
  fly_tb_txn r;
  int debt;
  int tries;
  logic [31:0] status;
  bring_up();
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  prefill(34'h0020_0000, 16384);

  // polls every 64 cycles, code 6 derates, code 3 does not
  reg_write(REG_REF, 32'h0004_0028);
  repeat (300) @(posedge clk);
  mr4_code = {NUM_RANKS * 2{8'h06}};
  repeat (400) @(posedge clk);
  reg_read(REG_REF_STATUS, status);
  if (status[17:16] != 2'b11) tb_error($sformatf("no derating after MR4 code 6: REF_STATUS %h", status));
  mr4_code = {NUM_RANKS * 2{8'h03}};
  repeat (400) @(posedge clk);
  reg_read(REG_REF_STATUS, status);
  if (status[17:16] != 2'b00) tb_error($sformatf("derating after MR4 code 3: REF_STATUS %h", status));
  reg_write(REG_REF, 32'h0000_0028);

  // short intervals and a postpone limit of 2 under load: forced refresh keeps the debt from passing it
  t = profile(0);
  t.refi = 16'd300;
  cov_write_bank0(t);
  reg_write(REG_REF, 32'h0000_0002);
  reg_write(REG_IRQ_STATUS, 32'h1f);
  background(34'h0020_0000, 16384, 48);
  for (int n = 0; n < 20; n++) begin
    repeat (100) @(posedge clk);
    cov_debt(0, 0, debt);
  end
  background_stop();
  irq_expect(IRQ_REF_OVERDUE, 0);

  // refresh held by a script past several intervals: REF_OVERDUE with the limit at 8
  reg_write(REG_REF, 32'h0000_0008);
  cov_load(COV_SCRIPTS, '{uc_word(OP_QUIESCE), uc_word(OP_WAIT, 3600), uc_word(OP_RELEASE), COV_END});
  cov_start(COV_SCRIPTS);
  wait_seq_idle(8000);
  irq_expect(IRQ_REF_OVERDUE, 1);
  repeat (3000) @(posedge clk);
  reg_write(REG_IRQ_STATUS, 32'h1f);

  // power-down with refresh postponed in it, then self-refresh entered with debt owed
  t.refi = 16'd400;
  cov_write_bank0(t);
  reg_write(REG_REF, 32'h0000_0002);
  reg_write(REG_PWR, 32'h0000_0008);
  repeat (3000) @(posedge clk);
  if (cmd_count[0][CMD_PDE] == 0 || cmd_count[0][CMD_PDX] == 0) tb_error("no power-down entry and exit");
  reg_write(REG_REF, 32'h0000_0004);
  repeat (1000) @(posedge clk);
  tries = 0;
  do begin
    cov_debt(0, 0, debt);
    tries++;
  end while (debt <= 0 && tries < 200);
  if (debt <= 0) tb_error("no refresh debt built up in power-down");
  reg_write(REG_PWR_CTRL, 32'h1);
  wait_ref_status(22, 1, 4000, status);
  if (status[3:0] != 4'd0) tb_error($sformatf("self-refresh entered with debt %0d", $signed(status[3:0])));

  // a read waits while SR_REQ holds its rank, with MR4 polling on so the exit polls first
  reg_write(REG_REF, 32'h0004_0004);
  r = make(0, 0, 34'h0020_0000, 1);
  send(r);
  repeat (600) @(posedge clk);
  if (r.done) tb_error("read completed while SR_REQ held its rank in self-refresh");
  reg_write(REG_PWR_CTRL, 32'h0);
  wait_done();
  reg_write(REG_PWR, 32'h0);

  // long intervals: an idle rank pulls in down to -15, read as -8
  t.refi = 16'd20000;
  cov_write_bank0(t);
  reg_write(REG_REF, 32'h0000_00f8);
  for (int n = 0; n < 10; n++) begin
    repeat (400) @(posedge clk);
    cov_debt(0, 0, debt);
  end
  if (debt != -8) tb_error($sformatf("debt %0d after pulling in with PULLIN_MAX 15, expected -8 as read", debt));
  reg_write(REG_REF, 32'h0000_0028);
  cov_write_bank0(profile(0));
endtask

// per-bank refresh: rounds, forced refresh, a script REFab at low debt and a self-refresh exit mid-round
task automatic test_cover_refresh_pb();
  timing_t t;
  int debt;
  int after;
  logic [31:0] status;
  bring_up(0);
  reg_write(REG_DEV, 32'h0000_1004);
  dev_cfg.ref_per_bank = 1;
  reg_write(REG_CTRL, 32'h1);
  prefill(34'h0020_0000, 16384);
  repeat (2500) @(posedge clk);

  // a postpone limit of 1 under load on every bank
  reg_write(REG_REF, 32'h0000_0001);
  background(34'h0020_0000, 16384, 48);
  repeat (3000) @(posedge clk);
  background_stop();

  // a script REFab pays what is owed, and no more than that
  reg_write(REG_REF, 32'h0000_0008);
  t = profile(0);
  t.refi_pb = 16'd100;
  cov_write_bank0(t);
  cov_load(COV_SCRIPTS, '{uc_word(OP_QUIESCE), cov_cmd(CMD_PREAB), cov_cmd(CMD_REFAB), uc_word(OP_RELEASE),
                          COV_END});
  reg_write(REG_PWR_CTRL, 32'h0);
  cov_debt(0, 0, debt);
  cov_start(COV_SCRIPTS);
  wait_seq_idle(4000);
  cov_debt(0, 0, after);
  if (debt >= 0 && after > 2) tb_error($sformatf("debt %0d after a script REFab from debt %0d", after, debt));
  wait_done();

  // one REFpb of a new round, then self-refresh by request and out again
  t.refi_pb = 16'd260;
  cov_write_bank0(t);
  cov_start(COV_SCRIPTS);
  wait_seq_idle(4000);
  repeat (300) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h1);
  wait_ref_status(22, 1, 4000, status);
  repeat (200) @(posedge clk);
  reg_write(REG_PWR_CTRL, 32'h0);
  wait_ref_status(22, 0, 4000, status);
  send(make(1, 0, 34'h0020_0040, 3));
  repeat (3000) @(posedge clk);
  reg_write(REG_REF, 32'h0000_0028);
  cov_write_bank0(profile(0));
endtask

task automatic run_test_cover(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cover_bursts": test_cover_bursts();
    "cover_order": test_cover_order();
    "cover_turns": test_cover_turns();
    "cover_timing_byte": test_cover_timing_byte();
    "cover_latency_30": test_cover_latency(26, 5);
    "cover_latency_rden0": test_cover_latency(0, 5);
    "cover_latency_wrlat0": test_cover_latency(8, 0);
    "cover_latency_1": test_cover_latency(1, 1);
    "cover_apb": test_cover_apb();
    "cover_switch": test_cover_switch();
    "cover_seq": test_cover_seq();
    "cover_refresh_ab": test_cover_refresh_ab();
    "cover_refresh_pb": test_cover_refresh_pb();
    default: found = 1'b0;
  endcase
endtask
