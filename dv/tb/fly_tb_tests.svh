task automatic test_smoke();
  fly_tb_txn w;
  fly_tb_txn r;
  bring_up();
  w = make(0, 1, 34'h1000, 3);
  send(w);
  wait_done();
  r = make(0, 0, 34'h1000, 3);
  send(r);
  wait_done();
  if (ref_model.bytes_checked != 64) tb_error($sformatf("%0d bytes checked, expected 64", ref_model.bytes_checked));
endtask

// back-to-back full writes from one port, then read back
task automatic test_write_readback();
  int ports;
  if (!$value$plusargs("PORTS=%d", ports)) ports = 1;
  bring_up();
  for (int n = 0; n < 16; n++) send(make(n % ports, 1, 34'h0008_0000 + AXI_ADDR_W'(n * 256), 15));
  wait_done();
  for (int n = 0; n < 16; n++) send(make(n % ports, 0, 34'h0008_0000 + AXI_ADDR_W'(n * 256), 15));
  wait_done();
endtask

// register reset values, access rules and wait states
task automatic test_apb_regs();
  logic [31:0] data;
  logic [TBANK_WORDS-1:0][31:0] bank_words;
  logic [APB_ADDR_W-1:0] unmapped[$];
  logic [APB_ADDR_W-1:0] read_only[$];
  bit err;

  reg_check(REG_CTRL, 32'h0);
  reg_check(REG_DEV, 32'h0000_1000);
  reg_check(REG_CAPACITY, 32'h0000_0800);
  reg_check(REG_MAP0, {2'd0, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1});
  reg_check(REG_MAP1, {2'd0, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11, 5'd10});
  reg_check(REG_MAP2, {2'd0, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17, 5'd16});
  reg_check(REG_MAP3, {2'd0, 5'd28, 5'd27, 5'd25, 5'd24, 5'd23, 5'd22});
  reg_check(REG_MAP4, {7'd0, 5'd0, 5'd26, 5'd9, 5'd8, 5'd7});
  reg_check(REG_BANK_XOR, 32'h0);
  reg_check(REG_SCHED0, 32'h040c_0100);
  reg_check(REG_SCHED1, 32'h000c_0040);
  reg_check(REG_REF, 32'h0000_0028);
  reg_check(REG_PWR, 32'h0);
  reg_check(REG_PWR_CTRL, 32'h0);
  reg_check(REG_MR4_TABLE, 32'hc401_2333);
  reg_check(REG_SEQ_CTRL, 32'h0);
  reg_check(REG_SEQ_START, 32'h0);
  reg_check(REG_SEQ_ENTRY01, 32'h0);
  reg_check(REG_SEQ_ENTRY2U, 32'h0);
  reg_check(REG_UC_ADDR, 32'h0);
  reg_check(REG_STATUS, 32'h0000_0004, 32'h03ff_001f);
  reg_check(REG_SEQ_RESULT, 32'h0);
  reg_check(REG_IRQ_STATUS, 32'h0);
  reg_check(REG_IRQ_ENABLE, 32'h0);
  reg_check(REG_Q_STATUS, 32'h0);
  reg_check(REG_ID, FLY_ID);
  bank_words = tbank_words(profile(0));
  for (int sp = 0; sp < NUM_SP; sp++) begin
    for (int w = 0; w < TBANK_WORDS; w++) begin
      reg_check(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), bank_words[w]);
    end
  end

  // no wait states on ordinary accesses
  reg_read(REG_ID, data);
  if (apb_waits != 0) tb_error($sformatf("read of ID took %0d wait states", apb_waits));
  reg_write(REG_IRQ_ENABLE, 32'h0);
  if (apb_waits != 0) tb_error($sformatf("write of IRQ_ENABLE took %0d wait states", apb_waits));

  // unmapped addresses, both directions
  unmapped = '{12'h00c, 12'h028, 12'h02c, 12'h038, 12'h03c, 12'h050, 12'h05c, 12'h078, 12'h07c, 12'h08c, 12'h0a0,
               12'h0fc, 12'h128, 12'h13c, 12'h168, 12'h1a8, 12'h1bc, 12'h1c0, 12'h200, 12'h800, 12'hffc};
  foreach (unmapped[i]) begin
    apb_access(0, unmapped[i], '0, data, err);
    if (!err) tb_error($sformatf("read of unmapped %h: no PSLVERR", unmapped[i]));
    reg_write_expect(unmapped[i], 32'hffff_ffff, 1);
  end

  // read-only registers refuse writes and keep their value
  read_only = '{REG_STATUS, REG_REF_STATUS, REG_SEQ_RESULT, REG_Q_STATUS, REG_ID};
  foreach (read_only[i]) reg_write_expect(read_only[i], 32'h0000_0003, 1);
  reg_check(REG_ID, FLY_ID);
  reg_check(REG_STATUS, 32'h0000_0004, 32'h0000_001f);

  // writable fields and reserved bits
  reg_write(REG_SCHED0, 32'hffff_ffff);
  reg_check(REG_SCHED0, 32'h1f1f_03ff);
  reg_write(REG_SCHED0, 32'h040c_0100);
  reg_write(REG_SCHED1, 32'hffff_ffff);
  reg_check(REG_SCHED1, 32'h000f_03ff);
  reg_write(REG_SCHED1, 32'h000c_0040);
  reg_write(REG_BANK_XOR, 32'hffff_ffff);
  reg_check(REG_BANK_XOR, 32'h009f_9f9f);
  reg_write(REG_BANK_XOR, 32'h0);
  reg_write(REG_IRQ_ENABLE, 32'hffff_ffff);
  reg_check(REG_IRQ_ENABLE, 32'h0000_001f);
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_SEQ_START, 32'hffff_ffff);
  reg_check(REG_SEQ_START, 32'h0000_03ff);
  reg_write(REG_SEQ_START, 32'h0);
  reg_write(REG_SEQ_ENTRY01, 32'hffff_ffff);
  reg_check(REG_SEQ_ENTRY01, 32'h03ff_03ff);
  reg_write(REG_SEQ_ENTRY01, 32'h0);
  reg_write(REG_PWR_CTRL, 32'hffff_fffc);
  reg_check(REG_PWR_CTRL, 32'h0);

  // pstrb is ignored, the whole word is written
  pstrb <= 4'b0001;
  reg_write(REG_SEQ_ENTRY2U, 32'h0155_0222);
  pstrb <= 4'hf;
  reg_check(REG_SEQ_ENTRY2U, 32'h0155_0222);
  reg_write(REG_SEQ_ENTRY2U, 32'h0);

  // the interrupt status clears by writing one and no event has set it
  reg_write(REG_IRQ_STATUS, 32'h0000_001f);
  reg_check(REG_IRQ_STATUS, 32'h0);
  if (irq !== 1'b0) tb_error("irq high with no status bit");

  // microcode port needs the hold
  reg_write_expect(REG_UC_DATA, 32'h1234_5678, 1);
  apb_access(0, REG_UC_DATA, '0, data, err);
  if (!err) tb_error("UC_DATA read without CFG_HOLD: no PSLVERR");
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_UC_ADDR, 32'd1000);
  reg_write(REG_UC_DATA, 32'h2000_0011);
  reg_write(REG_UC_DATA, 32'h2000_0022);
  reg_write(REG_UC_DATA, 32'h2000_0033);
  reg_check(REG_UC_ADDR, 32'd1003);
  reg_write(REG_UC_ADDR, 32'd1000);
  for (int i = 0; i < 3; i++) begin
    reg_read(REG_UC_DATA, data);
    if (apb_waits != 1) tb_error($sformatf("UC_DATA read took %0d wait states, expected 1", apb_waits));
    if (data !== 32'h2000_0011 + 32'(i) * 32'h11) tb_error($sformatf("UC_DATA word %0d reads %h", 1000 + i, data));
  end
  reg_check(REG_UC_ADDR, 32'd1003);

  // timing banks: the inactive ones need the hold, the active one a stopped controller
  reg_write(REG_TBANK0 + REG_TBANK_STEP + 12'h4, 32'h0405_1122);
  reg_check(REG_TBANK0 + REG_TBANK_STEP + 12'h4, 32'h0405_1122);
  reg_write(REG_TBANK0 + REG_TBANK_STEP + 12'h4, bank_words[1]);
  reg_write(REG_CTRL, 32'h0);
  reg_write_expect(REG_TBANK0 + REG_TBANK_STEP + 12'h4, 32'h0405_1122, 1);
  reg_write_expect(REG_TBANK0 + 2 * REG_TBANK_STEP + 12'h0, 32'h0405_1122, 1);
  reg_check(REG_TBANK0 + REG_TBANK_STEP + 12'h4, bank_words[1]);
  reg_write(REG_TBANK0 + 12'h8, 32'h020a_0e11);
  reg_check(REG_TBANK0 + 12'h8, 32'h020a_0e11);
  reg_write(REG_TBANK0 + 12'h8, bank_words[2]);
  reg_write(REG_CTRL, 32'h1);
  reg_write_expect(REG_TBANK0 + 12'h8, 32'h020a_0e11, 1);
  reg_check(REG_TBANK0 + 12'h8, bank_words[2]);
  reg_write_expect(REG_UC_DATA, 32'h0, 1);
  reg_write(REG_CTRL, 32'h0);
  reg_check(REG_CTRL, 32'h0);

  // a running script refuses microcode and inactive-bank writes even under the hold
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_UC_ADDR, 32'h300);
  reg_write(REG_UC_DATA, {4'(OP_WAIT), 28'd600});
  reg_write(REG_UC_DATA, {4'(OP_END), 28'd0});
  reg_write(REG_SEQ_START, 32'h300);
  reg_write(REG_CTRL, 32'h0);
  reg_write(REG_SEQ_CTRL, 32'h1);
  repeat (20) @(posedge clk);
  reg_check(REG_STATUS, 32'h0, 32'h0000_0004);
  reg_write(REG_CTRL, 32'h2);
  reg_write_expect(REG_UC_DATA, 32'h0, 1);
  apb_access(0, REG_UC_DATA, '0, data, err);
  if (!err) tb_error("UC_DATA read while the sequencer runs: no PSLVERR");
  reg_write_expect(REG_TBANK0 + 2 * REG_TBANK_STEP, bank_words[0], 1);
  reg_write(REG_CTRL, 32'h0);
  wait_seq_idle(2000);
  reg_write(REG_SEQ_START, 32'h0);

  // a switch to the active set point raises FC_DONE, and irq follows status and enable
  reg_write(REG_IRQ_ENABLE, 32'h0000_0001);
  fc_request(0);
  repeat (8) @(posedge clk);
  if (fc_rsp_abort_q.size() != 1 || fc_rsp_abort_q[0] != 0) tb_error("no response to a switch to the active set point");
  fc_rsp_abort_q.delete();
  fc_rsp_cycle_q.delete();
  reg_check(REG_IRQ_STATUS, 32'h0000_0001);
  if (irq !== 1'b1) tb_error("irq low with FC_DONE set and enabled");
  reg_write(REG_IRQ_ENABLE, 32'h0000_0002);
  @(posedge clk);
  if (irq !== 1'b0) tb_error("irq high with FC_DONE disabled");
  reg_write(REG_IRQ_STATUS, 32'h0000_0001);
  reg_check(REG_IRQ_STATUS, 32'h0);
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// every burst kind, size and length class on every port and id, written then read back
task automatic test_bursts();
  int lens[$] = '{0, 1, 2, 3, 7, 15, 31, 63, 127, 255};
  logic [AXI_ADDR_W-1:0] addr;
  fly_tb_txn t;
  int id;
  bring_up();
  set_pacing(80, 80, 80);
  prefill(34'h0010_0000, 64 * 1024);
  addr = 34'h0010_0000;
  id = 0;
  for (int size = 0; size <= 4; size++) begin
    foreach (lens[i]) begin
      if ((lens[i] + 1) << size > 4096) continue;
      for (int p = 0; p < NUM_PORTS; p++) begin
        // aligned and unaligned incr
        t = make(p, 1, addr + AXI_ADDR_W'(p * 4096 + 3 * size), lens[i], size, BURST_INCR, id);
        if (((t.addr & 12'hfff) + t.bytes_total()) > 4096) t.addr = addr + AXI_ADDR_W'(p * 4096);
        t.fill(2);
        send(t);
        send(make(p, 0, t.addr, lens[i], size, BURST_INCR, id + 1));
        id = (id + 2) % 16;
      end
      wait_done();
    end
    // wrap of each legal length
    for (int wl = 1; wl <= 15; wl = wl * 2 + 1) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        t = make(p, 1, addr + AXI_ADDR_W'(p * 4096 + 256 + (5 << size)), wl, size, BURST_WRAP, id);
        t.lock = (wl == 3);
        t.fill(1);
        send(t);
        send(make(p, 0, t.addr + AXI_ADDR_W'(2 << size), wl, size, BURST_WRAP, id + 1));
        id = (id + 2) % 16;
      end
      wait_done();
    end
  end

  // every id of every port, exclusive and not
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int i = 0; i < 16; i++) begin
      t = make(p, 1, addr + AXI_ADDR_W'(8192 + 64 * i + 1024 * p), 1, 4, BURST_INCR, i);
      t.lock = i[0];
      send(t);
      t = make(p, 0, addr + AXI_ADDR_W'(8192 + 64 * i + 1024 * p), 1, 4, BURST_INCR, i);
      t.lock = i[1];
      t.qos = 4'(i);
      send(t);
    end
  end
  wait_done();
  if (ref_model.bytes_unknown != 0) tb_error($sformatf("%0d read bytes had no known value", ref_model.bytes_unknown));
endtask

// error bursts mixed with good ones on one id keep their place
task automatic test_errors();
  fly_tb_txn t;
  bring_up();
  reg_write(REG_CAPACITY, 32'h0000_0040);
  prefill(34'h0000_0000, 8 * 1024);
  set_pacing(60, 60, 70);
  for (int round = 0; round < 4; round++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int id;
      id = (round * 3 + p) % 16;
      send(make(p, 1, 34'h0000_0100 + AXI_ADDR_W'(p * 512), 7, 4, BURST_INCR, id));
      send(make(p, 1, 34'h0400_0000 + AXI_ADDR_W'(round * 4096), 3, 4, BURST_INCR, id));
      t = make(p, 1, 34'h0000_0200 + AXI_ADDR_W'(p * 512), 3, 2, BURST_FIXED, id);
      send(t);
      send(make(p, 1, 34'h2_0000_0000 + AXI_ADDR_W'(p * 64), 0, 4, BURST_INCR, id));
      send(make(p, 1, 34'h0000_0300 + AXI_ADDR_W'(p * 512), 1, 4, BURST_INCR, (id + 1) % 16));
      send(make(p, 0, 34'h0000_0100 + AXI_ADDR_W'(p * 512), 7, 4, BURST_INCR, id));
      send(make(p, 0, 34'h03ff_fff0, 0, 4, BURST_INCR, id));
      send(make(p, 0, 34'h0400_0000, 15, 4, BURST_INCR, id));
      send(make(p, 0, 34'h0000_0200, 3, 3, BURST_FIXED, id));
      send(make(p, 0, 34'h3_ffff_ff00, 1, 4, BURST_WRAP, id));
      send(make(p, 0, 34'h0000_0040, 1, 4, BURST_INCR, id));
    end
    wait_done();
  end
endtask

// random traffic from all ports with backpressure on every channel, optionally with error bursts mixed in
task automatic test_rand_traffic();
  int count;
  int max_open;
  int span;
  int rready;
  int bready;
  int wvalid;
  int with_errors;
  if (!$value$plusargs("COUNT=%d", count)) count = 600;
  if (!$value$plusargs("MAX_OPEN=%d", max_open)) max_open = 40;
  if (!$value$plusargs("SPAN=%d", span)) span = 32 * 1024;
  if (!$value$plusargs("RREADY=%d", rready)) rready = 70;
  if (!$value$plusargs("BREADY=%d", bready)) bready = 70;
  if (!$value$plusargs("WVALID=%d", wvalid)) wvalid = 75;
  if (!$value$plusargs("ERRORS=%d", with_errors)) with_errors = 0;
  if (force_per_bank) begin
    bring_up(0);
    reg_write(REG_DEV, 32'h0000_1004);
    dev_cfg.ref_per_bank = 1;
    reg_write(REG_CTRL, 32'h1);
  end else begin
    bring_up();
  end
  prefill(34'h0020_0000, span);
  set_pacing(rready, bready, wvalid);
  for (int n = 0; n < count; n++) begin
    fly_tb_txn t;
    t = random_txn($urandom_range(NUM_PORTS - 1), $urandom_range(1), 34'h0020_0000, span,
                   ($urandom_range(7) == 0) ? 63 : 7);
    if (with_errors && $urandom_range(19) == 0) begin
      t.burst = BURST_FIXED;
      t.len = $urandom_range(0, 15);
      t.addr = (t.addr >> t.size) << t.size;
      if (t.write) t.fill(0);
    end else if (with_errors && $urandom_range(19) == 0) begin
      t.addr += AXI_ADDR_W'(map_cfg.capacity_bytes);
    end
    send(t);
    while (sent - completed() >= max_open) @(posedge clk);
  end
  wait_done();
  if (ref_model.bytes_checked == 0) tb_error("no read byte was checked");
endtask

// reads and writes meeting on one chunk
task automatic test_same_addr();
  fly_tb_txn w;
  fly_tb_txn r;
  logic [AXI_ADDR_W-1:0] a;
  bring_up();
  prefill(34'h0030_0000, 4096);
  set_pacing(100, 100, 100);
  a = 34'h0030_0000;

  // read after a full write and after a partial write, in flight together and after B
  for (int full = 1; full >= 0; full--) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      w = make(p, 1, a, 1);
      if (!full) w.fill(1);
      send(w);
      send(make((p + 1) % NUM_PORTS, 0, a, 1));
      send(make(p, 0, a, 1, 4, BURST_INCR, 1));
      wait_txn(w);
      send(make((p + 2) % NUM_PORTS, 0, a, 1));
      wait_done();
      a += 64;
    end
  end

  // write after read
  for (int p = 0; p < NUM_PORTS; p++) begin
    r = make(p, 0, a, 1);
    send(r);
    send(make((p + 1) % NUM_PORTS, 1, a, 1));
    wait_done();
    send(make(p, 0, a, 1));
    wait_done();
    a += 64;
  end

  // write after write, on one port and on two
  for (int p = 0; p < NUM_PORTS; p++) begin
    send(make(p, 1, a, 1));
    w = make(p, 1, a + 16, 0);
    w.fill(1);
    send(w);
    send(make((p + 1) % NUM_PORTS, 1, a, 1, 4, BURST_INCR, 3));
    wait_done();
    send(make(p, 0, a, 1));
    wait_done();
    a += 64;
  end

  // the same chunk entering from two ports in one cycle
  for (int p = 0; p < NUM_PORTS; p++) begin
    w = make(p, 1, a, 1);
    r = make((p + 1) % NUM_PORTS, 0, a, 1);
    w.delay = 2;
    r.delay = 2;
    send(w);
    send(r);
    wait_done();
    w = make(p, 1, a, 1);
    w.fill(1);
    send(w);
    send(make((p + 2) % NUM_PORTS, 1, a + 16, 0));
    send(make((p + 1) % NUM_PORTS, 0, a, 1));
    wait_done();
    send(make(p, 0, a, 1));
    wait_done();
    a += 64;
  end

  // many writes and reads hammering a few chunks
  set_pacing(60, 60, 60);
  for (int n = 0; n < 300; n++) begin
    send(random_txn($urandom_range(NUM_PORTS - 1), $urandom_range(1), 34'h0030_0000, 4096, 3, 0));
    while (sent - completed() >= 24) @(posedge clk);
  end
  wait_done();
endtask

// all three ports write one channel at once with same-id bursts spanning both channels
task automatic test_three_port_writes();
  bring_up();
  prefill(34'h0040_0000, 8192);
  set_pacing(100, 50, 100);
  for (int n = 0; n < 16; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fly_tb_txn t;
      t = make(p, 1, 34'h0040_0000 + AXI_ADDR_W'(n * 128 + p * 4096), (n % 2 == 0) ? 1 : 7, 4, BURST_INCR, n % 4);
      if (n % 3 == 0) t.fill(1);
      send(t);
    end
  end
  wait_done();
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, 34'h0040_0000 + AXI_ADDR_W'(p * 4096), 127));
  wait_done();
endtask

// reset under traffic, then a transfer on every port and on apb in the first cycle after reset
task automatic test_reset_traffic();
  fly_tb_txn first_rd[NUM_PORTS];
  fly_tb_txn first_wr[NUM_PORTS];
  longint release_cycle;
  bring_up();
  set_pacing(70, 70, 70);
  for (int n = 0; n < 120; n++) begin
    send(random_txn($urandom_range(NUM_PORTS - 1), $urandom_range(1), 34'h0050_0000, 16384, 15));
  end
  repeat (150) @(posedge clk);

  rst_n <= 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    ar_req[p].delete();
    aw_req[p].delete();
  end
  repeat (4) @(posedge clk);
  ref_model.reset();
  sent = 0;
  ref_model.reads_done = 0;
  ref_model.writes_done = 0;
  map_cfg_reset();
  active_sp = 0;
  for (int sp = 0; sp < NUM_SP; sp++) tim_bank[sp] = profile(0);
  set_pacing(100, 100, 100);
  for (int p = 0; p < NUM_PORTS; p++) begin
    first_wr[p] = make(p, 1, 34'h0060_0000 + AXI_ADDR_W'(p * 64), 1, 4, BURST_INCR, p);
    first_rd[p] = make(p, 0, 34'h0060_1000 + AXI_ADDR_W'(p * 64), 1, 4, BURST_INCR, p);
    send(first_wr[p]);
    send(first_rd[p]);
  end
  @(posedge clk);

  // the apb setup phase goes out with the release, driven here because the apb process starts a cycle later
  rst_n <= 1;
  release_cycle = cycle;
  psel <= 1;
  penable <= 0;
  pwrite <= 0;
  paddr <= REG_ID;
  @(posedge clk);
  penable <= 1;
  @(posedge clk);
  if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== FLY_ID) begin
    tb_error($sformatf("first apb read after reset: pready %b pslverr %b prdata %h", pready, pslverr, prdata));
  end
  psel <= 0;
  penable <= 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (first_wr[p].accept_cycle != release_cycle + 1) begin
      tb_error($sformatf("port %0d: AW not taken in the first cycle after reset (%0d, release %0d)", p,
                         first_wr[p].accept_cycle, release_cycle));
    end
    if (first_rd[p].accept_cycle != release_cycle + 1) begin
      tb_error($sformatf("port %0d: AR not taken in the first cycle after reset (%0d, release %0d)", p,
                         first_rd[p].accept_cycle, release_cycle));
    end
  end

  // the queued transfers wait for the initialization and then complete
  bring_up();
  wait_done();
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, 34'h0060_0000 + AXI_ADDR_W'(p * 64), 1));
  wait_done();
  if (ref_model.bytes_checked != NUM_PORTS * 32) tb_error("reads after reset were not checked");
endtask

// ar to act and read data to r on an idle controller, unloaded read latency
task automatic test_latency();
  fly_tb_txn r;
  dram_loc_t loc;
  longint ar_to_act;
  longint data_to_r;
  bring_up();
  repeat (300) @(posedge clk);
  for (int ch = 0; ch < NUM_CH; ch++) begin
    act_cycle[ch] = -1;
    rddata_first_cycle[ch] = -1;
  end
  rvalid_first_cycle[0] = -1;
  r = make(0, 0, 34'h0070_0000, 0);
  send(r);
  wait_done();
  loc = map_addr(r.addr);
  if (act_cycle[loc.ch] < 0 || act_loc[loc.ch].addr.bank != loc.addr.bank || act_loc[loc.ch].addr.row != loc.addr.row)
  begin
    tb_error("no ACT of the read's bank and row seen");
  end
  // cycles between the cycle of the input event and the cycle its result is on the outputs
  ar_to_act = act_cycle[loc.ch] - r.accept_cycle;
  data_to_r = rvalid_first_cycle[0] - rddata_first_cycle[loc.ch];
  figure("ar_to_act", ar_to_act, 4);
  figure("rddata_to_r", data_to_r, 3);
  $display("unloaded read latency %0d cycles", r.done_cycle - r.accept_cycle);
endtask

// 2 KB sequential reads from all ports, data cycles over cycles with refresh left out
task automatic test_bandwidth();
  int reads_per_port;
  longint busy;
  longint span;
  if (!$value$plusargs("READS=%d", reads_per_port)) reads_per_port = 12;
  bring_up();
  for (int ch = 0; ch < NUM_CH; ch++) begin
    rddata_cycles[ch] = 0;
    refresh_cycles[ch] = 0;
    refresh_last[ch] = 0;
  end
  window_cycles = 0;
  window_last = 0;
  window_open = 0;
  count_window = 1;
  for (int n = 0; n < reads_per_port; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      // each port streams through its own region, two banks apart from the next port
      send(make(p, 0, 34'h0100_0000 + AXI_ADDR_W'(p) * 34'h0010_2000 + AXI_ADDR_W'(n * 2048), 127, 4,
                BURST_INCR, n % 4));
    end
  end
  wait_done();
  count_window = 0;
  window_open = 0;
  busy = 0;
  span = 0;
  for (int ch = 0; ch < NUM_CH; ch++) begin
    busy += rddata_cycles[ch];
    span += window_last - refresh_last[ch];
  end
  $display("data cycles %0d of %0d channel cycles", busy, span);
  if (span == 0) begin
    tb_error("no read data seen");
  end else begin
    $display("FIGURE data_bus_use_pct %0d 85 %s", busy * 100 / span, busy * 100 >= 85 * span ? "PASS" : "FAIL");
    if (busy * 100 < 85 * span) tb_error("data-bus use below 85%");
  end
endtask

// a read of a chunk entering around the issue of a partial write to it, and the mirror cases
task automatic test_same_cycle_issue();
  fly_tb_txn w;
  fly_tb_txn r;
  logic [AXI_ADDR_W-1:0] a;
  bring_up();
  prefill(34'h0030_0000, 4096);
  a = 34'h0030_0000;
  for (int gap = 0; gap < 24; gap++) begin
    for (int kind = 0; kind < 3; kind++) begin
      w = make(0, 1, a, 1);
      if (kind != 1) w.fill(1);
      r = make(1, 0, a, 1);
      r.delay = gap;
      if (kind == 2) begin
        send(r);
        w.delay = gap;
        send(w);
      end else begin
        send(w);
        send(r);
      end
      wait_done(4000);
      send(make(2, 0, a, 1));
      wait_done(4000);
      a = 34'h0030_0000 + AXI_ADDR_W'(((gap * 3 + kind) * 32) % 4096);
    end
  end
endtask

// a read after a newer write to a chunk whose older write still serves a forward
task automatic test_stale_forward();
  fly_tb_txn w1;
  fly_tb_txn w2;
  logic [AXI_ADDR_W-1:0] a;
  bring_up();
  prefill(34'h0030_0000, 4096);
  for (int n = 0; n < 24; n++) begin
    a = 34'h0030_0000 + AXI_ADDR_W'((n * 96) % 4096);
    w1 = make(0, 1, a, 1);
    send(w1);
    send(make(1, 0, a, 1));
    w2 = make(2, 1, a, 1);
    w2.delay = n % 6;
    send(w2);
    send(make(1, 0, a, 1, 4, BURST_INCR, 2));
    wait_txn(w2);
    send(make(0, 0, a, 1, 4, BURST_INCR, 3));
    send(make(1, 0, a, 1, 4, BURST_INCR, 4));
    wait_done(4000);
  end
endtask

// the reset map keeps distinct addresses below the capacity apart, and a programmed map with bank xor carries traffic
task automatic test_addr_map();
  fly_tb_txn w0;
  fly_tb_txn w1;
  fly_tb_txn r0;
  logic [31:0] map_words[5];
  bring_up();

  // two addresses that differ in one bit below the capacity keep their own data
  for (int b = 5; b < 31; b++) begin
    logic [AXI_ADDR_W-1:0] a;
    a = 34'h0000_0040;
    w0 = make(0, 1, a, 1);
    w1 = make(1, 1, a ^ (AXI_ADDR_W'(1) << b), 1);
    send(w0);
    wait_done();
    send(w1);
    wait_done();
    r0 = make(2, 0, a, 1);
    send(r0);
    wait_done();
    if (r0.rdata.size() != 2 || r0.rdata[0] !== w0.data[0] || r0.rdata[1] !== w0.data[1]) begin
      tb_error($sformatf("reset map: a write to %h changed the data at %h", w1.addr, a));
    end
  end

  // a permuted one-rank map: channel on address bit 6, rows from bit 15, bank bits xored with row bits
  map_words[0] = {2'd0, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd0};
  map_words[1] = {2'd0, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11, 5'd10};
  map_words[2] = {2'd0, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17, 5'd16};
  map_words[3] = {2'd0, 5'd27, 5'd26, 5'd25, 5'd24, 5'd23, 5'd22};
  map_words[4] = {7'd0, 5'd1, 5'd28, 5'd9, 5'd8, 5'd7};
  reg_write(REG_CTRL, 32'h0);
  for (int i = 0; i < 5; i++) reg_write(REG_MAP0 + APB_ADDR_W'(4 * i), map_words[i]);
  reg_write(REG_BANK_XOR, 32'h0082_8180);
  reg_write(REG_CTRL, 32'h1);
  prefill(34'h0020_0000, 65536);
  set_pacing(80, 80, 80);
  for (int n = 0; n < 300; n++) begin
    send(random_txn($urandom_range(NUM_PORTS - 1), $urandom_range(1), 34'h0020_0000, 65536, 15));
    while (sent - completed() >= 40) @(posedge clk);
  end
  wait_done();
endtask

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "addr_map": test_addr_map();
    "write_readback": test_write_readback();
    "apb_regs": test_apb_regs();
    "bursts": test_bursts();
    "errors": test_errors();
    "rand_traffic": test_rand_traffic();
    "rand_traffic_hp": begin
      // the high-priority bound is stated for per-bank refresh
      force_per_bank = 1;
      test_rand_traffic();
    end
    "same_addr": test_same_addr();
    "three_port_writes": test_three_port_writes();
    "reset_traffic": test_reset_traffic();
    "latency": test_latency();
    "bandwidth": test_bandwidth();
    "same_cycle_issue": test_same_cycle_issue();
    "stale_forward": test_stale_forward();
    "fswitch": test_fswitch();
    "switch_timeout_abort": test_switch_timeout_abort();
    "fault_after_swap": test_fault_after_swap();
    "seq_faults": test_seq_faults();
    "cfg_hold_reload": test_cfg_hold_reload();
    "switch_after_refab": test_switch_after_refab();
    "switch_max_debt": test_switch_max_debt();
    "phyupd": test_phyupd();
    "quiesce_same_addr": test_quiesce_same_addr();
    "mr4_derate": test_mr4_derate();
    "refresh_pb": test_refresh_pb();
    "self_refresh": test_self_refresh();
    "sr_entry_debt": test_sr_entry_debt();
    "sr_reentry": test_sr_reentry();
    "modes": test_modes();
    "switch_after_refpb": begin
      force_per_bank = 1;
      test_switch_after_refab();
    end
    "switch_max_debt_pb": begin
      force_per_bank = 1;
      test_switch_max_debt();
    end
    "sr_entry_debt_pb": begin
      force_per_bank = 1;
      test_sr_entry_debt();
    end
    "sr_reentry_pb": begin
      force_per_bank = 1;
      test_sr_reentry();
    end
    "modes_two_ranks": begin
      force_ranks = 2;
      test_modes();
    end
    "modes_byte": begin
      force_byte_mode = 1;
      test_modes();
    end
    "modes_mixed": begin
      force_ranks = 2;
      force_byte_mode = 1;
      force_per_bank = 1;
      test_modes();
    end
    "hp_latency": test_hp_latency();
    "hp_long_read": test_hp_long_read();
    "hp_long_read_conflict": test_hp_long_read_conflict();
    "hp_long_read_hits": test_hp_long_read_hits();
    "hp_raw_partial": test_hp_raw_partial();
    "hp_raw_full": test_hp_raw_full();
    "hp_blocked_be_lane": test_hp_blocked_be_lane();
    "hp_row_conflict": test_hp_row_conflict();
    "hp_promote_chain": test_hp_promote_chain();
    "hp_stream_writes": test_hp_stream_writes();
    "hp_id_blocked": test_hp_id_blocked();
    "switch_after_srx": test_switch_after_srx();
    "irq_each": test_irq_each();
    "apb_after_reset": test_apb_after_reset();
    "reg_write_traffic": test_reg_write_traffic();
    "ctrlupd": test_ctrlupd();
    default: begin
      bit found = 1'b0;
      if (!found) run_test_regress(name, found);
      if (!found) run_test_review(name, found);
      if (!found) run_test_cover(name, found);
      if (!found) run_test_corner(name, found);
      if (!found) run_test_marks(name, found);
      if (!found) run_test_bound(name, found);
      if (!found) run_test_keep(name, found);
      if (!found) $fatal(1, "unknown test %s", name);
    end
  endcase
  wait_done();
  if (completed() != sent) ref_model.report_open();
endtask
