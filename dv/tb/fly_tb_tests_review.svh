// review findings

function automatic bit accepted(fly_tb_txn t);
  return t.accept_cycle > 0;
endfunction

// best-effort reads on one port until it holds count of them, each one chunk in its own bank and row
task automatic fill_port_reads(input int port, input int count, input logic [AXI_ADDR_W-1:0] base,
                               output fly_tb_txn reads[$]);
  longint limit;
  reads.delete();
  for (int n = 0; n < count; n++) begin
    fly_tb_txn t;
    t = make(port, 0, base + AXI_ADDR_W'(n * 4096 + (n % 4) * 64), 1, 4, BURST_INCR, n % 12, 0);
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

// 32 best-effort reads outstanding on a port with R held back: a 33rd waits, a high-priority read does not
task automatic test_ar_outstanding_hp();
  fly_tb_txn reads[$];
  fly_tb_txn extra;
  fly_tb_txn hp;
  longint unloaded;
  longint latency;
  longint limit;
  hp_setup();
  hp_unloaded(1, unloaded);

  // the 33rd best-effort read waits while R is held
  rready_pct[0] = 0;
  fill_port_reads(0, AR_DEPTH, HP_BASE, reads);
  extra = make(0, 0, HP_BASE + 34'h40, 1, 4, BURST_INCR, 3, 0);
  send(extra);
  repeat (400) @(posedge clk);
  if (accepted(extra)) tb_error($sformatf("best-effort read %0d accepted with %0d outstanding on its port",
                                          AR_DEPTH + 1, AR_DEPTH));
  rready_pct[0] = 100;
  wait_done();

  // with the port full again, a high-priority read is taken and completes within its bound once R runs
  rready_pct[0] = 0;
  fill_port_reads(0, AR_DEPTH, HP_BASE + 34'h800, reads);
  repeat (200) @(posedge clk);
  hp = make(0, 0, HP_BASE + 34'h2c0, 1, 4, BURST_INCR, 15, 15);
  send(hp);
  limit = cycle + 40;
  while (!accepted(hp) && cycle < limit) @(posedge clk);
  if (!accepted(hp)) begin
    tb_error($sformatf("high-priority read not accepted with %0d best-effort reads outstanding", AR_DEPTH));
    rready_pct[0] = 100;
    wait_done();
    return;
  end
  rready_pct[0] = 100;
  wait_txn(hp);
  latency = hp.done ? hp.done_cycle - hp.accept_cycle : 100000;
  wait_done();
  figure("ar_outstanding_hp_latency", latency, unloaded + hp_slack());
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
endtask

task automatic run_test_review(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ar_outstanding_hp": test_ar_outstanding_hp();
    "seq_illegal_cas": test_seq_illegal_cas();
    default: found = 1'b0;
  endcase
endtask
