  // mission path against the phy side, outside the unit's windows
  int  mission_cycles = 0;
  int  mission_mismatch = 0;
  int  mission_lag_max = 0;
  int  quiet_after_window = 0;
  bit  mission_check_en = 1;
  logic [NUM_CH-1:0][47:0] mc_hist[4];

  function automatic logic [47:0] cmd_word(logic valid, logic [3:0] cmd, logic [NUM_RANKS-1:0] cs,
                                           logic [BANK_W-1:0] bank, logic [ROW_W-1:0] row,
                                           logic [COL_W-1:0] col);
    return valid ? {1'b1, 6'(cmd), 4'(cs), 4'(bank), 20'(row), 8'(col), 5'd0} : '0;
  endfunction

  always @(posedge clk) begin
    for (int h = 3; h > 0; h--) mc_hist[h] <= mc_hist[h-1];
    for (int c = 0; c < NUM_CH; c++) begin
      mc_hist[0][c] <= cmd_word(mc_cmd_valid[c], mc_cmd[c], mc_cs[c], mc_bank[c], mc_row[c], mc_col[c]);
    end
    if (mc_phyupd_ack || mc_phyupd_req) quiet_after_window <= 64;
    else if (quiet_after_window > 0) quiet_after_window <= quiet_after_window - 1;

    if (mission_check_en && trn_rst_n !== 1'bx && !mc_phyupd_ack && !mc_phyupd_req && quiet_after_window == 0) begin
      mission_cycles++;
      for (int c = 0; c < NUM_CH; c++) begin
        logic [47:0] now;
        now = cmd_word(phy_cmd_valid[c], phy_cmd[c], phy_cs[c], phy_bank[c], phy_row[c], phy_col[c]);
        if (now != cmd_word(mc_cmd_valid[c], mc_cmd[c], mc_cs[c], mc_bank[c], mc_row[c], mc_col[c])
            || (phy_cmd_valid[c] && (phy_prim[c] != '0 || phy_ma[c] != mc_ma[c] || phy_op[c] != mc_op[c]))
            || phy_wrdata_en[c] != mc_wrdata_en[c]
            || (mc_wrdata_en[c] && (phy_wrdata[c] != mc_wrdata[c] || phy_wrdata_mask[c] != mc_wrdata_mask[c]))
            || phy_rddata_en[c] != mc_rddata_en[c]
            || mc_rddata_valid[c] !== phy_rddata_valid[c]
            || (phy_rddata_valid[c] && mc_rddata[c] !== phy_rddata[c])) begin
          mission_mismatch++;
          if (mission_mismatch <= 5) begin
            $error("mission path ch%0d differs from the controller side in cycle %0d (cmd %h/%h en %b/%b rd %b/%b)",
                   c, u_mc.edge_n, now, mc_hist[0][c], phy_wrdata_en[c], mc_wrdata_en[c], phy_rddata_valid[c],
                   mc_rddata_valid[c]);
          end
          for (int h = 0; h < 4; h++) begin
            if (now != '0 && now == mc_hist[h][c] && h + 1 > mission_lag_max) mission_lag_max = h + 1;
          end
        end
      end
    end
  end

  // unit's own cycles in a frequency change, the pll handshake excluded
  longint fc_start_at = -1;
  longint pll_req_at;
  longint pll_cycles;
  int     fc_own[$];
  logic   init_complete_q;
  logic   init_start_q;
  logic   pll_req_q;
  logic   pll_ack_q;

  always @(posedge clk) begin
    init_complete_q <= mc_init_complete;
    init_start_q <= mc_init_start;
    pll_req_q <= pll_req;
    pll_ack_q <= pll_ack;
    if (mc_init_start && !init_start_q && mc_init_complete && trn_rst_n) begin
      fc_start_at = u_mc.edge_n;
      pll_cycles = 0;
    end
    if (pll_req && !pll_req_q) pll_req_at = u_mc.edge_n;
    if (pll_ack && !pll_ack_q && fc_start_at >= 0) pll_cycles += u_mc.edge_n - pll_req_at;
    if (fc_start_at >= 0 && mc_init_complete && !init_complete_q) begin
      fc_own.push_back(int'(u_mc.edge_n - fc_start_at - pll_cycles));
      $display("frequency change: %0d cycles of the unit's own, %0d in the pll handshake (budget 128)",
               u_mc.edge_n - fc_start_at - pll_cycles, pll_cycles);
      fc_start_at = -1;
    end
    if (!mc_init_start) fc_start_at = -1;
  end

  // handshake trace for debugging
  bit trace_handshakes = 0;
  logic phyupd_req_q;
  logic phyupd_ack_q;

  initial if ($test$plusargs("TRACE")) trace_handshakes = 1;

  always @(posedge clk) begin
    if (trace_handshakes) begin
      if (pll_req !== pll_req_q || pll_ack !== pll_ack_q || mc_init_complete !== init_complete_q
          || mc_init_start !== init_start_q || mc_phyupd_req !== phyupd_req_q || mc_phyupd_ack !== phyupd_ack_q)
        $display("%0t cycle %0d: init start %b freq %0d complete %b, pll req %b freq %0d ack %b, model sp %0d, phyupd req %b ack %b",
                 $realtime, u_mc.edge_n, mc_init_start, mc_init_freq, mc_init_complete, pll_req, pll_freq, pll_ack,
                 model_sp, mc_phyupd_req, mc_phyupd_ack);
      phyupd_req_q <= mc_phyupd_req;
      phyupd_ack_q <= mc_phyupd_ack;
    end
  end

  // outputs while the unit is in reset, from the first edge with trn_rst_n low
  int  reset_cycles = 0;
  int  reset_faults = 0;
  bit  pll_req_allowed = 1;
  bit  pll_check_en = 0;

  always @(posedge clk) begin
    if (trn_rst_n === 1'b0) begin
      reset_cycles++;
      if (reset_cycles > 1 && (mc_phyupd_req !== 1'b0 || mc_init_complete !== 1'b0 || pll_req !== 1'b0
                               || pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0 || irq !== 1'b0)) begin
        reset_faults++;
        if (reset_faults <= 5)
          $error("in reset: phyupd_req %b init_complete %b pll_req %b pready %b pslverr %b prdata %h irq %b",
                 mc_phyupd_req, mc_init_complete, pll_req, pready, pslverr, prdata, irq);
      end
    end else begin
      reset_cycles = 0;
    end
  end

  // after a reset of the unit with no frequency change asked for, the recovery makes no pll request
  always @(posedge clk) begin
    if (trn_rst_n === 1'b0 && !mc_init_start) pll_req_allowed = 0;
    if (mc_init_start === 1'b1 || u_test.pll_moves_expected) pll_req_allowed = 1;
    if (pll_check_en && pll_req === 1'b1 && !pll_req_allowed && trn_rst_n === 1'b1) begin
      reset_faults++;
      pll_req_allowed = 1;
      $error("pll_req raised after a reset of the unit with mc_init_start low (freq %b)", pll_freq);
    end
  end

  // apb: ready in every cycle out of reset, read data only in the completing cycle of a good read
  int apb_faults = 0;

  always @(posedge clk) begin
    if (trn_rst_n === 1'b1 && reset_cycles == 0) begin
      if (pready !== 1'b1) begin
        apb_faults++;
        if (apb_faults <= 5) $error("pready low out of reset");
      end
      if (!(psel && penable && !pwrite && !pslverr) && prdata !== '0) begin
        apb_faults++;
        if (apb_faults <= 5) $error("prdata %h outside the completing cycle of a read", prdata);
      end
    end
  end

  // the write eye's MR14 writes reach FSP-WR, which must be the set the DRAM works from
  int fsp_faults = 0;

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (mc_phyupd_ack && phy_cmd_valid[c] && phy_prim[c] == '0 && phy_cmd[c] == CMD_MRW && phy_ma[c] == 6'd14) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (phy_cs[c][r] && fsp_wr[c][r] !== fsp_op[c][r]) begin
            fsp_faults++;
            if (fsp_faults <= 5)
              $error("MRW MR14 of the unit to ch%0d rank %0d with FSP-WR %b and FSP-OP %b", c, r, fsp_wr[c][r],
                     fsp_op[c][r]);
          end
        end
      end
    end
  end

  // the first round after a reset of the unit stops the oscillator of its ranks before it starts it
  logic [NUM_CH-1:0]                osc_stop_due;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] osc_stopped;
  bit osc_order_check = 0;
  int osc_order_faults = 0;

  always @(posedge clk) begin
    if (trn_rst_n === 1'b0) begin
      osc_stop_due <= '1;
      osc_stopped <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (mc_phyupd_ack && osc_stop_due[c] && phy_cmd_valid[c] && phy_prim[c] == '0 && phy_cmd[c] == CMD_MPC) begin
          if (phy_op[c] == MPC_OSC_STOP) osc_stopped[c] <= osc_stopped[c] | phy_cs[c];
          if (phy_op[c] == MPC_OSC_START) begin
            osc_stop_due[c] <= 1'b0;
            if (osc_order_check && (phy_cs[c] & ~osc_stopped[c]) != '0) begin
              osc_order_faults++;
              if (osc_order_faults <= 5)
                $error("first oscillator round after the reset starts ch%0d ranks %b without OSC_STOP", c, phy_cs[c]);
            end
          end
        end
      end
    end
  end
