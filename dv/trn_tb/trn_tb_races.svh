  // unit activity at the phy ports once the acknowledge has been withdrawn
  bit     withdraw_watch = 0;
  int     withdraw_faults = 0;
  int     withdraw_seen = 0;
  int     late_enables = 0;
  longint watch_n = 0;
  longint ack_low_at = -1;
  logic   watch_ack_q = 0;
  longint unit_rd_due[NUM_CH][$];
  longint unit_wr_due[NUM_CH][$];

  function automatic bit same_group(int c);
    return tb_trn_top.phy_cmd_valid[c] === tb_trn_top.mc_cmd_valid[c]
           && (!tb_trn_top.mc_cmd_valid[c]
               || (tb_trn_top.phy_prim[c] == '0 && tb_trn_top.phy_cmd[c] == tb_trn_top.mc_cmd[c]
                   && tb_trn_top.phy_cs[c] == tb_trn_top.mc_cs[c] && tb_trn_top.phy_bank[c] == tb_trn_top.mc_bank[c]
                   && tb_trn_top.phy_row[c] == tb_trn_top.mc_row[c] && tb_trn_top.phy_col[c] == tb_trn_top.mc_col[c]
                   && tb_trn_top.phy_ma[c] == tb_trn_top.mc_ma[c] && tb_trn_top.phy_op[c] == tb_trn_top.mc_op[c]));
  endfunction

  function automatic void withdraw_fault(string msg);
    withdraw_faults++;
    if (withdraw_faults <= 10) fail(msg);
    else errors++;
  endfunction

  function automatic bit take_due(ref longint due[$], input longint n);
    while (due.size() > 0 && due[0] < n) void'(due.pop_front());
    if (due.size() > 0 && due[0] == n) begin
      void'(due.pop_front());
      return 1;
    end
    return 0;
  endfunction

  // Enables of the unit's commands up to the first cycle with the acknowledge low are still due, as the
  // specification lets that data drain. Anything else of the unit after that cycle is a fault.
  always @(posedge tb_trn_top.clk) begin
    if (withdraw_watch) begin
      logic ack;
      logic req;
      ack = tb_trn_top.mc_phyupd_ack;
      req = tb_trn_top.mc_phyupd_req;
      watch_n++;
      if (ack && !watch_ack_q) begin
        ack_low_at = -1;
        for (int c = 0; c < NUM_CH; c++) begin
          unit_rd_due[c].delete();
          unit_wr_due[c].delete();
        end
      end
      if (!ack && watch_ack_q && req) begin
        ack_low_at = watch_n;
        withdraw_seen++;
      end

      for (int c = 0; c < NUM_CH; c++) begin
        bit unit_cmd;
        bit rd_due;
        bit wr_due;
        unit_cmd = tb_trn_top.phy_cmd_valid[c] && !same_group(c);

        // commands of the unit's window
        if (((ack && ack_low_at < 0) || watch_n == ack_low_at) && unit_cmd && tb_trn_top.phy_prim[c] == '0) begin
          if (tb_trn_top.phy_cmd[c] == CMD_MRR
              || (tb_trn_top.phy_cmd[c] == CMD_MPC && tb_trn_top.phy_op[c] inside {MPC_RD_FIFO, MPC_RD_DQCAL})) begin
            unit_rd_due[c].push_back(watch_n + longint'(cfg.sp[tb_trn_top.u_mc.sp].rddata_en));
            unit_rd_due[c].push_back(watch_n + longint'(cfg.sp[tb_trn_top.u_mc.sp].rddata_en) + 1);
          end
          if (tb_trn_top.phy_cmd[c] == CMD_MPC && tb_trn_top.phy_op[c] == MPC_WR_FIFO) begin
            unit_wr_due[c].push_back(watch_n + longint'(cfg.sp[tb_trn_top.u_mc.sp].wrlat));
            unit_wr_due[c].push_back(watch_n + longint'(cfg.sp[tb_trn_top.u_mc.sp].wrlat) + 1);
          end
        end

        if (ack_low_at >= 0 && watch_n > ack_low_at) begin
          rd_due = take_due(unit_rd_due[c], watch_n);
          wr_due = take_due(unit_wr_due[c], watch_n);
          if (rd_due || wr_due) late_enables++;
          if (unit_cmd)
            withdraw_fault($sformatf("ch%0d: command %0d prim %0d op %h from the unit %0d cycles after the first cycle with the acknowledge low",
                                     c, tb_trn_top.phy_cmd[c], tb_trn_top.phy_prim[c], tb_trn_top.phy_op[c],
                                     watch_n - ack_low_at));
          if (watch_n >= ack_low_at + 2 && tb_trn_top.mc_cmd_valid[c] && !same_group(c))
            withdraw_fault($sformatf("ch%0d: controller command %0d not passed %0d cycles after the acknowledge fell", c,
                                     tb_trn_top.mc_cmd[c], watch_n - ack_low_at));
          if (tb_trn_top.phy_rddata_en[c] && !tb_trn_top.mc_rddata_en[c] && !rd_due)
            withdraw_fault($sformatf("ch%0d: phy_rddata_en with no read command and no controller enable, %0d cycles after the acknowledge fell",
                                     c, watch_n - ack_low_at));
          if (rd_due && tb_trn_top.mc_rddata_en[c])
            withdraw_fault($sformatf("ch%0d: read enables of the unit and of the controller in one cycle, %0d cycles after the acknowledge fell",
                                     c, watch_n - ack_low_at));
          if (tb_trn_top.phy_wrdata_en[c] && !tb_trn_top.mc_wrdata_en[c] && !wr_due)
            withdraw_fault($sformatf("ch%0d: phy_wrdata_en of the unit %0d cycles after the acknowledge fell", c,
                                     watch_n - ack_low_at));
          if (wr_due && tb_trn_top.mc_wrdata_en[c])
            withdraw_fault($sformatf("ch%0d: write enables of the unit and of the controller in one cycle, %0d cycles after the acknowledge fell",
                                     c, watch_n - ack_low_at));
        end
      end
      watch_ack_q = ack;
    end
  end

  // A read-eye start whose acknowledge is withdrawn some cycles after the unit's first command, with reads and
  // writes of the controller on both channels as soon as the request falls.
  task automatic test_withdraw_traffic(int first, int last);
    logic [31:0] st;
    mission_cfg();
    cfg.ranks = 2'b01;
    bring_up();
    train_and_check(0, 6'h3f);
    cfg.sweep[STEP_RDEYE] = '{code_start: 40, code_end: 160, code_step: 1, vref_en: 0, vref_start: 0, vref_end: 0,
                              vref_step: 1, repeats: 2, min_width: 4, edge_zeros: 4, edge_offset: 0};
    for (int w = 0; w < 3; w++)
      reg_write(R_SWEEP + 12'(16 * STEP_RDEYE + 4 * w), sweep_words(cfg.sweep[STEP_RDEYE])[w]);
    cfg.steps = S_RDEYE;
    cfg.target_sp = 0;
    cfg.start_ranks = 2'b01;
    cfg.start_chs = 2'b11;
    cfg.win_per_step = 1;
    reg_write(R_TRAIN, train_word(cfg));

    // The script ends with the largest gap of the set point. Without CBT and Vref waits that is T_WR_RD, so the
    // controller's reads and writes follow the window within 16 cycles.
    cfg.sp[0].t_vref = 16;
    cfg.sp[0].t_cbt = 16;
    reg_write(R_SP + 12'(8), sp_words(cfg.sp[0])[2]);
    tb_trn_top.u_mc.upd_end_wait = '{16, 8, 4};
    tb_trn_top.u_mc.burst_len = 6;
    tb_trn_top.u_mc.traffic_gap = 0;
    tb_trn_top.u_mc.refresh_on = 1;
    withdraw_watch = 1;

    for (int w = first; w <= last; w++) begin
      int seen;
      snapshot(0);
      irq_clear();
      seen = withdraw_seen;
      tb_trn_top.u_mc.traffic_on = 1;
      command(CMD_START);

      // count from the unit's first command in the window
      do @(posedge tb_trn_top.clk);
      while (!(tb_trn_top.mc_phyupd_ack === 1'b1 && tb_trn_top.phy_cmd_valid != '0));
      repeat (w) @(posedge tb_trn_top.clk);
      tb_trn_top.u_mc.upd_withdraw_now = 1;
      wait (tb_trn_top.mc_phyupd_ack === 1'b0);
      wait (tb_trn_top.mc_phyupd_req === 1'b0);
      tb_trn_top.u_mc.upd_withdraw_now = 0;
      note($sformatf("acknowledge withdrawn %0d cycles after the first command", w));
      cycles(400);
      tb_trn_top.u_mc.traffic_on = 0;
      wait_idle(ST_BUSY, 20000, "withdrawn start", 16);
      cycles(200);

      irq_status(st);
      checks++;
      if (withdraw_seen == seen) fail($sformatf("withdrawal %0d: the acknowledge fell with the request low", w));
      if (st[NUM_ERR-1:0] !== err_bit(ERR_WITHDRAW) || !st[IRQ_EV0+EV_DONE])
        fail($sformatf("withdrawal %0d: IRQ_STATUS %h, expected WITHDRAW and DONE", w, st));
      for (int c = 0; c < NUM_CH; c++) begin
        tb_codes_t got;
        read_rank(0, c, 0, got);
        checks++;
        if (got !== prior[c][0]) begin
          fail($sformatf("withdrawal %0d: ch%0d codes changed by the cut read eye", w, c));
          show_codes("seen", got);
          show_codes("before", prior[c][0]);
        end
      end
    end
    withdraw_watch = 0;
    $display("withdrawals %0d, unit enables drained after the fall %0d, faults %0d, controller reads checked %0d",
             withdraw_seen, late_enables, withdraw_faults, tb_trn_top.u_mc.reads_checked);
    checks++;
    if (tb_trn_top.u_mc.reads_checked == 0) fail("no controller read was checked");
  endtask
