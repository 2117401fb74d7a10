  // status polled every few cycles, so that the bus is not busy all the time
  task automatic wait_idle(int bit_index, longint limit_cycles, string what, int gap = 64);
    logic [31:0] st;
    longint start;
    start = tb_trn_top.u_mc.edge_n;
    do begin
      cycles(gap);
      reg_read(R_STATUS, st);
    end while (st[bit_index] && tb_trn_top.u_mc.edge_n - start < limit_cycles);
    if (st[bit_index]) fail($sformatf("%s still running after %0d cycles", what, limit_cycles));
  endtask

  function automatic void note(string what);
    $display("%0t cycle %0d: %s", $realtime, tb_trn_top.u_mc.edge_n, what);
  endfunction

  task automatic set_resets(bit unit, bit controller);
    @(posedge tb_trn_top.clk);
    tb_trn_top.trn_rst_n <= unit;
    tb_trn_top.mc_rst_n <= controller;
  endtask

  task automatic check_ports(int ch, int rank, tb_codes_t expected, string what);
    tb_codes_t seen;
    seen = port_codes(ch, rank);
    checks++;
    if (seen !== port_view(expected)) begin
      fail($sformatf("%s: ch%0d rank %0d codes at the phy ports differ", what, ch, rank));
      show_codes("seen", seen);
      show_codes("expected", port_view(expected));
    end
  endtask

  function automatic void show_codes(string label, tb_codes_t r);
    $display("  %s: ca %0d cs %0d wr_dqs %0d/%0d gate %0d/%0d rd_dqs %0d/%0d rd_vref %0d/%0d vref_ca %0d vref_dq %0d",
             label, r.ca, r.cs, r.wr_dqs[0], r.wr_dqs[1], r.gate[0], r.gate[1], r.rd_dqs[0], r.rd_dqs[1],
             r.rd_vref[0], r.rd_vref[1], r.vref_ca, r.vref_dq);
    for (int l = 0; l < LANES; l++) begin
      string rd;
      string wr;
      rd = "";
      wr = "";
      for (int b = 0; b < LANE_BITS; b++) begin
        rd = {rd, $sformatf(" %0d", r.rd_dq[l][b])};
        wr = {wr, $sformatf(" %0d", r.wr_dq[l][b])};
      end
      $display("    lane %0d rd_dq%s | wr_dq%s | d0 %0d e0_rd %0d e0_gate %0d", l, rd, wr, r.d0[l],
               $signed(r.e0_rd[l]), $signed(r.e0_gate[l]));
    end
  endfunction

  // power-up: resets, configuration, default fill, first switch to set point 0, dram reset and zq
  task automatic bring_up();
    logic [31:0] id;
    logic [31:0] st;
    bit done;
    tb_trn_top.trn_rst_n = 0;
    tb_trn_top.mc_rst_n = 0;
    tb_trn_top.dram_reset_n = 0;
    tb_trn_top.u_mc.ranks = cfg.ranks;
    tb_trn_top.u_mc.byte_mode = cfg.byte_mode;
    model_setup();
    for (int s = 0; s < NUM_SP; s++)
      cfg.sp[s] = sp_with_delays(cfg.sp[s], real'(fly_tb_pkg::PERIOD_PS[s]), tb_trn_top.u_phy.code_delay_ps(s));
    if (test_name == "powerup" || test_name == "trn_powerup") tb_trn_top.pll_check_en = 1;
    cycles(10);
    set_resets(1, 1);
    cycles(4);
    note("resets released");
    reg_read(R_ID, id);
    if (id !== TRN_ID) fail($sformatf("ID reads %h", id));
    program_cfg(cfg);
    reg_write(R_IRQ_ENABLE, 32'hffff_ffff);

    note("configured");
    command(CMD_FILL);
    wait_idle(ST_FILL_BUSY, 2000, "default fill", 8);
    drift_cleared();
    reg_read(R_STATUS, st);
    checks++;
    if (st[9:8] !== 2'd0) fail($sformatf("active set point %0d after the fill", st[9:8]));
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) check_ports(c, r, default_codes(cfg), "default fill");
    end

    note("filled");
    tb_trn_top.u_mc.switch_to(0, done);
    if (!done) fail("first switch to set point 0 did not complete");
    note("at set point 0");
    wait_idle(ST_FC_BUSY, 2000, "first switch", 8);
    irq_clear();

    cycles(20);
    tb_trn_top.dram_reset_n = 1;
    cycles(20);
    tb_trn_top.u_mc.zq_init();
    tb_trn_top.pll_check_en = 1;
  endtask

  // one training start, waited for to its end
  task automatic train(int target, logic [NUM_STEPS-1:0] steps, logic [NUM_RANKS-1:0] ranks = '1,
                       logic [NUM_CH-1:0] chs = '1, bit expect_done = 1);
    logic [31:0] st;
    cfg.target_sp = SP_W'(target);
    cfg.steps = steps;
    cfg.start_ranks = ranks;
    cfg.start_chs = chs;
    reg_write(R_TRAIN, train_word(cfg));
    reg_write(R_IRQ_STATUS, 32'(1) << (IRQ_EV0 + EV_DONE));
    t0 = tb_trn_top.u_mc.edge_n;
    pll_moves_expected = 1;
    command(CMD_START);
    wait_idle(ST_BUSY, 4_000_000, $sformatf("training of set point %0d steps %b", target, steps), 256);
    pll_moves_expected = 0;
    irq_status(st);
    if (expect_done && !st[IRQ_EV0+EV_DONE]) begin
      cycles(500);
      irq_status(st);
      fail($sformatf("training of set point %0d: DONE %s when BUSY fell", target,
                     st[IRQ_EV0+EV_DONE] ? "raised only later" : "not raised, nor 500 cycles later"));
    end
    $display("trained set point %0d steps %b ranks %b in %0d cycles, %0d windows", target, steps, ranks,
             tb_trn_top.u_mc.edge_n - t0, tb_trn_top.u_mc.windows);
  endtask

  task automatic switch_to(int target);
    bit done;
    tb_trn_top.u_mc.switch_to(target, done);
    if (!done) fail($sformatf("switch to set point %0d did not complete", target));
    wait_idle(ST_FC_BUSY, 2000, "switch", 8);
    if (done) after_load(target);
  endtask

  // offsets of the loaded set point, from its stored references
  task automatic after_load(int s);
    logic [63:0] w;
    tb_codes_t stored;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        win_read(s, c, r, CW_REF, w);
        stored = '0;
        for (int l = 0; l < LANES; l++) stored.d0[l] = w[16*l+:16];
        loaded(s, c, r, stored);
      end
    end
  endtask

  // mission traffic for a while, with refresh
  task automatic traffic_for(int n);
    tb_trn_top.u_mc.refresh_on = 1;
    tb_trn_top.u_mc.traffic_on = 1;
    cycles(n);
    tb_trn_top.u_mc.traffic_on = 0;
    cycles(100);
  endtask
