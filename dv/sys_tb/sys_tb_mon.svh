  // mission path against the controller side in the same cycle
  longint mission_cycles = 0;
  int     mission_mismatch = 0;
  int     mission_lag_max = 0;
  int     ack_low_cycles = 0;
  int     unit_beats[NUM_CH];
  logic   trn_rst_q = 1'b0;
  logic [NUM_CH-1:0][47:0] mc_hist[4];

  function automatic logic [47:0] cmd_word(logic valid, logic [3:0] cmd, logic [NUM_RANKS-1:0] cs,
                                           logic [BANK_W-1:0] bank, logic [ROW_W-1:0] row, logic [COL_W-1:0] col);
    return valid ? {1'b1, 6'(cmd), 4'(cs), 4'(bank), 20'(row), 8'(col), 5'd0} : '0;
  endfunction

  function automatic void mission_fail(int ch, string what);
    mission_mismatch++;
    if (mission_mismatch <= 8) tb_error($sformatf("mission path ch%0d: %s", ch, what));
  endfunction

  always @(posedge clk) begin
    bit owned;
    for (int h = 3; h > 0; h--) mc_hist[h] <= mc_hist[h-1];
    for (int c = 0; c < NUM_CH; c++) begin
      mc_hist[0][c] <= cmd_word(mc_cmd_valid[c], mc_cmd[c], mc_cs[c], mc_bank[c], mc_row[c], mc_col[c]);
    end
    ack_low_cycles <= (mc_phyupd_ack === 1'b1) ? 0 : ack_low_cycles + 1;
    trn_rst_q <= (trn_rst_n === 1'b0);

    // the controller owns the group two cycles after the acknowledge fell and from the first edge in reset
    owned = ack_low_cycles >= 2 || (trn_rst_n === 1'b0 && trn_rst_q);
    if (rst_n === 1'b1 && trn_rst_n !== 1'bx) begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic [47:0] now;

        // read data goes to the controller unless the unit still counts its own beats
        if (trn_rst_n === 1'b0) unit_beats[c] = 0;
        if (phy_rddata_valid[c] === 1'b1 && unit_beats[c] > 0) begin
          unit_beats[c]--;
          if (mc_rddata_valid[c] !== 1'b0) mission_fail(c, "a read beat of the unit reached the controller");
        end else if (mc_rddata_valid[c] !== phy_rddata_valid[c]) begin
          mission_fail(c, $sformatf("rddata_valid %b at the controller, %b from the phy", mc_rddata_valid[c],
                                    phy_rddata_valid[c]));
        end
        if (phy_rddata_valid[c] === 1'b1 && mc_rddata[c] !== phy_rddata[c]) mission_fail(c, "read data differs");
        if (phy_rddata_en[c] === 1'b1 && mc_rddata_en[c] !== 1'b1 && trn_rst_n === 1'b1) unit_beats[c]++;

        if (!owned) continue;
        mission_cycles++;
        now = cmd_word(phy_cmd_valid[c], phy_cmd[c], phy_cs[c], phy_bank[c], phy_row[c], phy_col[c]);
        if (now !== cmd_word(mc_cmd_valid[c], mc_cmd[c], mc_cs[c], mc_bank[c], mc_row[c], mc_col[c])
            || (phy_cmd_valid[c] && (phy_prim[c] !== '0 || phy_ma[c] !== mc_ma[c] || phy_op[c] !== mc_op[c]))) begin
          mission_fail(c, $sformatf("command %h at the phy, %h from the controller", now,
                                    cmd_word(mc_cmd_valid[c], mc_cmd[c], mc_cs[c], mc_bank[c], mc_row[c], mc_col[c])));
          for (int h = 0; h < 4; h++) begin
            if (now != '0 && now == mc_hist[h][c] && h + 1 > mission_lag_max) mission_lag_max = h + 1;
          end
        end
        if (mc_wrdata_en[c] === 1'b1 && (phy_wrdata_en[c] !== 1'b1 || phy_wrdata[c] !== mc_wrdata[c]
                                         || phy_wrdata_mask[c] !== mc_wrdata_mask[c])) begin
          mission_fail(c, "write data differs");
        end
        if (ack_low_cycles >= 16 && phy_wrdata_en[c] !== mc_wrdata_en[c]) mission_fail(c, "wrdata_en differs");
        if (mc_rddata_en[c] === 1'b1 && phy_rddata_en[c] !== 1'b1) mission_fail(c, "rddata_en dropped");
        if (ack_low_cycles >= 16 && phy_rddata_en[c] !== mc_rddata_en[c]) mission_fail(c, "rddata_en differs");
      end
    end
  end

  // windows from the acknowledge rise to the request fall, and whether an oscillator started
  longint win_start[$];
  longint win_len[$];
  int     win_sp[$];
  bit     win_osc[$];
  longint ack_rise = -1;
  bit     osc_seen;
  logic   ack_q = 1'b0;
  logic   req_q = 1'b0;

  // oscillator run as the device sees it, start to stop on channel 0
  longint osc_start_at = -1;
  longint osc_runs[$];
  int     osc_run_sp[$];

  always @(posedge clk) begin
    if (phy_cmd_valid[0] === 1'b1 && phy_prim[0] == '0 && phy_cmd[0] == CMD_MPC) begin
      if (phy_op[0] == MPC_OSC_START) osc_start_at = cycle;
      if (phy_op[0] == MPC_OSC_STOP && osc_start_at >= 0) begin
        osc_runs.push_back(cycle - osc_start_at);
        osc_run_sp.push_back(int'(clock_sp));
        osc_start_at = -1;
      end
    end
  end

  always @(posedge clk) begin
    ack_q <= mc_phyupd_ack;
    req_q <= mc_phyupd_req;
    if (mc_phyupd_ack === 1'b1 && ack_q !== 1'b1) begin
      ack_rise = cycle;
      osc_seen = 0;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (phy_cmd_valid[c] === 1'b1 && phy_prim[c] == '0 && phy_cmd[c] == CMD_MPC && phy_op[c] == MPC_OSC_START) begin
        osc_seen = 1;
      end
    end
    if (req_q === 1'b1 && mc_phyupd_req !== 1'b1 && ack_rise >= 0) begin
      win_start.push_back(ack_rise);
      win_len.push_back(cycle - ack_rise);
      win_sp.push_back(int'(clock_sp));
      win_osc.push_back(osc_seen);
      ack_rise = -1;
    end
  end

  // unit's own cycles in a frequency change, the pll handshake left out
  longint fc_start_at = -1;
  longint pll_req_at;
  longint pll_cycles;
  int     fc_own[$];
  int     fc_target[$];
  logic   init_complete_q;
  logic   init_start_q;
  logic   pll_req_q;
  logic   pll_ack_q;

  always @(posedge clk) begin
    init_complete_q <= mc_init_complete;
    init_start_q <= mc_init_start;
    pll_req_q <= pll_req;
    pll_ack_q <= pll_ack;
    if (mc_init_start === 1'b1 && init_start_q !== 1'b1 && mc_init_complete === 1'b1 && trn_rst_n === 1'b1) begin
      fc_start_at = cycle;
      pll_cycles = 0;
    end
    if (pll_req === 1'b1 && pll_req_q !== 1'b1) pll_req_at = cycle;
    if (pll_ack === 1'b1 && pll_ack_q !== 1'b1 && fc_start_at >= 0) pll_cycles += cycle - pll_req_at;
    if (fc_start_at >= 0 && mc_init_complete === 1'b1 && init_complete_q !== 1'b1) begin
      fc_own.push_back(int'(cycle - fc_start_at - pll_cycles));
      fc_target.push_back(int'(mc_init_freq));
      fc_start_at = -1;
    end
    if (mc_init_start !== 1'b1) fc_start_at = -1;
  end

  // traffic commands of the controller, for the switch blackout
  longint last_traffic = -1;
  longint traffic_log[$];
  bit     traffic_log_on = 0;

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (rst_n === 1'b1 && mc_cmd_valid[c] === 1'b1
          && mc_cmd[c] inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR}) begin
        last_traffic = cycle;
        if (traffic_log_on) traffic_log.push_back(cycle);
      end
    end
  end

  // handshake trace
  bit trace = 0;

  initial trace = $test$plusargs("TRACE");

  logic trace_ack_q;
  logic trace_req_q;

  always @(posedge clk) begin
    if (trace) begin
      if (pll_req !== pll_req_q || pll_ack !== pll_ack_q || mc_init_complete !== init_complete_q
          || mc_init_start !== init_start_q || mc_phyupd_req !== trace_req_q || mc_phyupd_ack !== trace_ack_q)
        $display("%0d: init start %b freq %0d complete %b, pll req %b freq %0d ack %b, sp %0d, phyupd req %b ack %b",
                 cycle, mc_init_start, mc_init_freq, mc_init_complete, pll_req, pll_freq, pll_ack, model_sp,
                 mc_phyupd_req, mc_phyupd_ack);
      trace_req_q <= mc_phyupd_req;
      trace_ack_q <= mc_phyupd_ack;
    end
  end

  // all-bank refresh of the controller, which a quiesce waits out before the blackout starts
  longint refab_last = -1;

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (rst_n === 1'b1 && mc_cmd_valid[c] === 1'b1 && mc_cmd[c] == CMD_REFAB) refab_last = cycle;
    end
  end

  // outputs of the unit in reset, from the cycle after the first edge that sees it low
  int reset_cycles = 0;

  always @(posedge clk) begin
    if (trn_rst_n === 1'b0) begin
      reset_cycles++;
      if (reset_cycles > 1 && (mc_phyupd_req !== 1'b0 || mc_init_complete !== 1'b0 || pll_req !== 1'b0
                               || trn_pready !== 1'b0 || trn_pslverr !== 1'b0 || trn_prdata !== '0
                               || trn_irq !== 1'b0)) begin
        tb_error($sformatf("unit in reset: phyupd_req %b init_complete %b pll_req %b pready %b pslverr %b prdata %h irq %b",
                           mc_phyupd_req, mc_init_complete, pll_req, trn_pready, trn_pslverr, trn_prdata, trn_irq));
      end
    end else begin
      reset_cycles = 0;
    end
  end

  // the write eye's MR14 writes reach FSP-WR, which must be the set the DRAM works from
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (mc_phyupd_ack && phy_cmd_valid[c] && phy_prim[c] == '0 && phy_cmd[c] == CMD_MRW && phy_ma[c] == 6'd14) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (phy_cs[c][r] && fsp_wr[c][r] !== fsp_op[c][r])
            tb_error($sformatf("MRW MR14 of the unit to ch%0d rank %0d with FSP-WR %b and FSP-OP %b", c, r,
                               fsp_wr[c][r], fsp_op[c][r]));
        end
      end
    end
  end

  // A write offset is applied only with no write burst in flight on its channel, from the write-type command
  // through its second data cycle. The codes change at the outputs one cycle after the offset is taken.
  int     wr_owed[NUM_CH];
  longint wr_last_cmd[NUM_CH];
  bit     wr_busy_q[NUM_CH];
  bit     wr_mission_q = 1'b0;
  int     wr_code_changes = 0;
  bit     show_wr_codes = $test$plusargs("SHOW_WR_CODES");
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] wr_code_q;

  always @(posedge clk) begin
    bit mission;
    mission = rst_n === 1'b1 && trn_rst_n === 1'b1 && mc_phyupd_ack !== 1'b1 && ack_low_cycles >= 2
              && mc_init_complete === 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      bit write_cmd;
      bit busy;
      write_cmd = phy_cmd_valid[c] === 1'b1 && phy_prim[c] == '0
                  && (phy_cmd[c] inside {CMD_WR, CMD_MWR} || (phy_cmd[c] == CMD_MPC && phy_op[c] == MPC_WR_FIFO));
      if (write_cmd) wr_last_cmd[c] = cycle;
      if (rst_n !== 1'b1 || trn_rst_n !== 1'b1 || cycle - wr_last_cmd[c] > 64) wr_owed[c] = 0;
      busy = write_cmd || wr_owed[c] > 0;
      if (write_cmd) wr_owed[c] += 2;
      if (phy_wrdata_en[c] === 1'b1 && wr_owed[c] > 0) wr_owed[c]--;
      if (show_wr_codes && phy_wr_dq_code[c] !== wr_code_q[c])
        $display("%0d: ch%0d write codes change, lane 0 bit 0 of rank 0 %0d to %0d, ack %b, complete %b, burst %b",
                 cycle, c, wr_code_q[c][0][0][0], phy_wr_dq_code[c][0][0][0], mc_phyupd_ack, mc_init_complete,
                 wr_busy_q[c]);
      if (mission && wr_mission_q && phy_wr_dq_code[c] !== wr_code_q[c]) begin
        wr_code_changes++;
        if (wr_busy_q[c]) tb_error($sformatf("ch%0d write codes changed under a write burst", c));
      end
      wr_busy_q[c] = busy;
      wr_code_q[c] = phy_wr_dq_code[c];
    end
    wr_mission_q = mission;
  end
