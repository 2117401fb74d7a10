module sys_tb_test;
  import fly_pkg::*;
  import fly_trn_pkg::*;
  import fly_tb_pkg::*;
  import trn_tb_pkg::*;
  import trn_phy_pkg::*;

  string       test_name;
  tb_cfg_t    cfg;
  int unsigned model_seed;
  longint      watchdog_cycles;
  int          sent;
  bit          bg_run;
  int          bg_active;
  int          figures_failed;

  // script entries of the boot image
  localparam int ENTRY_INIT = 'h000;
  localparam int ENTRY_FC[NUM_SP] = '{'h040, 'h080, 'h0c0};
  localparam int ENTRY_ABORT = 'h100;
  localparam int ENTRY_PHYUPD = 'h120;
  localparam int TFC[NUM_SP] = '{134, 67, 34};

  // mode registers of the switch scripts, MR12 and MR14 from training
  logic [7:0] mr12[NUM_SP][NUM_CH][NUM_RANKS];
  logic [7:0] mr14[NUM_SP][NUM_CH][NUM_RANKS];

  // training results as the unit reported them, per set point
  tb_codes_t trained[NUM_SP][NUM_CH][NUM_RANKS];
  longint      train_cycles[NUM_SP];
  real         train_us[NUM_SP];
  bit          training_now;

  // reference drift state, in 1/16 ps, from the device's counts and the rules of the oscillator rounds
  longint      ref_d[NUM_CH][NUM_RANKS][LANES];
  bit          ref_measured[NUM_CH][NUM_RANKS][LANES];
  longint      ref_candidate[NUM_CH][NUM_RANKS][LANES];
  bit          ref_held[NUM_CH][NUM_RANKS][LANES];
  longint      ref_d0[NUM_SP][NUM_CH][NUM_RANKS][LANES];
  real         round_ps[NUM_CH][NUM_RANKS][LANES];
  int          ref_in_use[NUM_CH][NUM_RANKS][LANES];
  int          counts_taken;

  // oscillator counts as the unit reads them, at its MRR of MR18
  typedef struct {
    int         ch;
    int         rank;
    int         sp;
    bit         base;
    logic [15:0] count[DIES];
    real        dqs2dq_ps[DIES];
    int         window;
  } count_read_t;

  count_read_t count_reads[$];

  // The interrupt is enabled for the ROUND event alone, and each event is acknowledged at once. A round's
  // counts may be taken once its event is seen and each channel has had the write gap that applies its offset.
  // The load of a frequency change takes the rounds seen before the change started.
  localparam logic [31:0] IRQ_ROUND = 32'(1) << (IRQ_EV0 + EV_ROUND);
  int rounds_ended;
  int rounds_seen;
  int rounds_applied;
  int load_rounds;
  int changes;
  int changes_loaded;

  initial begin
    forever begin
      int seen;
      @(posedge tb_sys.trn_irq);
      seen = tb_sys.win_len.size();
      rounds_seen = seen;
      rounds_ended++;
      if (tb_sys.trn_rst_n === 1'b1) trn_write(R_IRQ_STATUS, IRQ_ROUND);
      for (int c = 0; c < NUM_CH; c++) while (tb_sys.wr_busy_q[c]) @(posedge tb_sys.clk);
      repeat (3) @(posedge tb_sys.clk);
      if (rounds_applied < seen) rounds_applied = seen;
    end
  end

  always @(posedge tb_sys.mc_init_start) begin
    load_rounds = rounds_seen;
    changes++;
  end

  always @(posedge tb_sys.clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (tb_sys.mc_phyupd_ack === 1'b1 && tb_sys.phy_cmd_valid[c] === 1'b1 && tb_sys.phy_prim[c] == '0
          && tb_sys.phy_cmd[c] == CMD_MRR && tb_sys.phy_ma[c] == MR_OSC_LO) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          count_read_t e;
          if (!tb_sys.phy_cs[c][r]) continue;
          e.ch = c;
          e.rank = r;
          e.sp = int'(tb_sys.clock_sp);
          e.base = training_now;
          for (int d = 0; d < DIES; d++) begin
            e.count[d] = tb_sys.u_phy.osc_value(c, r, d);
            e.dqs2dq_ps[d] = tb_sys.u_phy.dqs2dq_ps(c, r, d);
          end
          e.window = tb_sys.win_len.size();
          count_reads.push_back(e);
        end
      end
    end
  end

  task automatic cycles(int n);
    repeat (n) @(posedge tb_sys.clk);
  endtask

  function automatic void note(string what);
    $display("%0d: %s", cycle, what);
  endfunction

  function automatic void figure(string name, longint value, longint limit);
    bit pass;
    pass = value >= 0 && value <= limit;
    $display("FIGURE %s %0d %0d %s", name, value, limit, pass ? "PASS" : "FAIL");
    if (!pass) begin
      figures_failed++;
      tb_error($sformatf("figure %s: %0d against the limit %0d", name, value, limit));
    end
  endfunction

  // controller registers
  task automatic mc_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, bit exp_err = 0);
    logic [31:0] unused;
    bit err;
    tb_sys.u_mc_apb.access(1, addr, data, unused, err);
    if (err != exp_err) tb_error($sformatf("controller write %h <- %h: pslverr %0d", addr, data, err));
    if (!err) fly_tb_mirror::write(addr, data);
  endtask

  task automatic mc_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    tb_sys.u_mc_apb.access(0, addr, '0, data, err);
    if (err) tb_error($sformatf("controller read %h: pslverr", addr));
  endtask

  // training unit registers
  task automatic trn_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, bit exp_err = 0);
    logic [31:0] unused;
    bit err;
    tb_sys.u_trn_apb.access(1, addr, data, unused, err);
    if (err != exp_err) tb_error($sformatf("unit write %h <- %h: pslverr %0d, expected %0d", addr, data, err, exp_err));
  endtask

  task automatic trn_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    tb_sys.u_trn_apb.access(0, addr, '0, data, err);
    if (err) tb_error($sformatf("unit read %h: pslverr", addr));
  endtask

  task automatic trn_command(int bit_index);
    trn_write(R_CMD, 32'(1) << bit_index);
  endtask

  task automatic trn_wait_low(int bit_index, longint limit, string what, int gap = 16);
    logic [31:0] st;
    longint start;
    start = cycle;
    do begin
      cycles(gap);
      trn_read(R_STATUS, st);
    end while (st[bit_index] && cycle - start < limit);
    if (st[bit_index]) tb_error($sformatf("%s still running after %0d cycles", what, limit));
  endtask

  task automatic program_trn(tb_cfg_t c);
    logic [2:0][31:0] sweep;
    logic [SP_WORDS-1:0][31:0] point;
    trn_write(R_TRAIN, train_word(c));
    trn_write(R_DEV, {27'd0, c.byte_mode, 2'd0, 2'(c.ranks)});
    trn_write(R_TRN_DEADLINE, c.trn_deadline);
    trn_write(R_TRK_DEADLINE, {8'd0, c.timeout, c.trk_deadline});
    trn_write(R_MR_A, {c.mr32, c.mr20, c.mr15, c.mr13});
    trn_write(R_MR_B, {10'd0, c.cbt_pat1, 2'd0, c.cbt_pat0, c.mr40});
    trn_write(R_LFSR_SEED, c.lfsr_seed);
    for (int s = 0; s < SWEEP_STEPS; s++) begin
      sweep = sweep_words(c.sweep[s]);
      for (int w = 0; w < 3; w++) trn_write(R_SWEEP + 12'(16 * s + 4 * w), sweep[w]);
    end
    for (int p = 0; p < NUM_SP; p++) begin
      point = sp_words(c.sp[p]);
      for (int w = 0; w < SP_WORDS; w++) trn_write(R_SP + 12'(32 * p + 4 * w), point[w]);
    end
  endtask

  // oscillator run time and code delay of each set point, from the clock and the channel model
  function automatic void scale_cfg();
    for (int s = 0; s < NUM_SP; s++) begin
      real code_ps;
      code_ps = tb_sys.u_phy.code_delay_ps(s);
      cfg.sp[s].osc_ps = RUN_PS_W'(longint'(cfg.sp[s].osc_run) * longint'(PERIOD_PS[s]));
      cfg.sp[s].code_scale = SCALE_W'(int'(4096.0 / code_ps + 0.5));
      cfg.sp[s].code_ps = PS_W'(int'(16.0 * code_ps + 0.5));
    end
  endfunction

  task automatic program_tracking(tb_cfg_t c);
    trn_write(R_OSC_LIMIT, {4'd0, c.osc_limit, 4'd0, c.osc_threshold});
    trn_write(R_VOTE, {c.gap_timeout, c.gate_threshold, c.vote_threshold});
    for (int p = 0; p < NUM_SP; p++) trn_write(R_SP + 12'(32 * p + 16), sp_words(c.sp[p])[4]);
    trn_write(R_TRK_CTRL, {16'd0, c.recenter_span, 2'd0, c.recenter_after_switch, c.trk_after_switch, c.gate_en,
                           c.rd_en, c.osc_timer, c.osc_en});
  endtask

  // code window
  task automatic win_read(int sp, int ch, int rank, int word, output logic [63:0] data);
    logic [31:0] lo;
    logic [31:0] hi;
    trn_wait_low(ST_WIN_BUSY, 400, "window access", 2);
    trn_write(R_WIN_ADDR, {25'd0, 2'(sp), 1'(ch), 1'(rank), 3'(word)});
    trn_write(R_WIN_CMD, 32'h1);
    trn_wait_low(ST_WIN_BUSY, 400, "window read", 2);
    trn_read(R_WIN_DATA_LO, lo);
    trn_read(R_WIN_DATA_HI, hi);
    data = {hi, lo};
  endtask

  task automatic win_write(int sp, int ch, int rank, int word, logic [63:0] data);
    trn_wait_low(ST_WIN_BUSY, 400, "window access", 2);
    trn_write(R_WIN_ADDR, {25'd0, 2'(sp), 1'(ch), 1'(rank), 3'(word)});
    trn_write(R_WIN_DATA_LO, data[31:0]);
    trn_write(R_WIN_DATA_HI, data[63:32]);
    trn_write(R_WIN_CMD, 32'h2);
    trn_wait_low(ST_WIN_BUSY, 400, "window write", 2);
  endtask

  task automatic read_rank(int sp, int ch, int rank, output tb_codes_t r);
    logic [7:0][63:0] w;
    for (int i = 0; i < STORE_WORDS; i++) win_read(sp, ch, rank, i, w[i]);
    r = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < LANE_DQ; b++) begin
        r.rd_dq[l][b] = w[W_RD_DQ0+l][8*b+:8];
        r.wr_dq[l][b] = w[W_WR_DQ0+l][8*b+:8];
      end
      r.rd_dq[l][8] = w[W_DMI_DQS][8*l+:8];
      r.wr_dq[l][8] = w[W_DMI_DQS][8*(2+l)+:8];
      r.wr_dqs[l] = w[W_DMI_DQS][8*(4+l)+:8];
      r.gate[l] = w[W_DMI_DQS][8*(6+l)+:8];
      r.rd_dqs[l] = w[W_READ][8*l+:8];
      r.rd_vref[l] = w[W_READ][8*(2+l)+:8];
      r.d0[l] = w[W_DIE][16*l+:16];
      r.e0_rd[l] = w[W_DIE][32+16*l+:16];
      r.e0_gate[l] = w[W_CA][24+16*l+:16];
    end
    r.vref_dq = w[W_READ][39:32];
    r.ca = w[W_CA][7:0];
    r.cs = w[W_CA][15:8];
    r.vref_ca = w[W_CA][23:16];
  endtask

  // codes the unit drives for one rank
  function automatic tb_codes_t port_codes(int ch, int rank);
    tb_codes_t r;
    r = '0;
    r.ca = tb_sys.phy_ca_code[ch][rank];
    r.cs = tb_sys.phy_cs_code[ch][rank];
    r.wr_dqs = tb_sys.phy_wr_dqs_code[ch][rank];
    r.gate = tb_sys.phy_gate_code[ch][rank];
    r.rd_dqs = tb_sys.phy_rd_dqs_code[ch][rank];
    r.rd_vref = tb_sys.phy_rd_vref_code[ch][rank];
    r.rd_dq = tb_sys.phy_rd_dq_code[ch][rank];
    r.wr_dq = tb_sys.phy_wr_dq_code[ch][rank];
    return r;
  endfunction

  // microcode words
  function automatic logic [31:0] uc_cmd(cmd_e code, int ma = 0, int op = 0, int swap = 0, int ch = 3, int rank = 3);
    return (32'd1 << 28) | (32'(code) << 24) | (32'(ch) << 22) | (32'(rank) << 20) | (32'(swap) << 18)
           | (32'(ma) << 9) | 32'(op);
  endfunction

  function automatic logic [31:0] uc_wait(int n);
    return (32'd2 << 28) | 32'(n);
  endfunction

  function automatic logic [31:0] uc_wreg(int register, int value);
    return (32'd5 << 28) | (32'(register) << 24) | 32'(value);
  endfunction

  function automatic logic [31:0] uc_br(int condition, int target, bit negate = 0);
    return (32'd6 << 28) | (32'(condition) << 24) | (32'(negate) << 23) | 32'(target);
  endfunction

  function automatic logic [31:0] uc_phy(int handshake, int sp_sel, int handler);
    return (32'd4 << 28) | (32'(handshake) << 26) | (32'(sp_sel) << 24) | 32'(handler);
  endfunction

  function automatic logic [31:0] uc_djnz(int register, int target);
    return (32'd11 << 28) | (32'(register) << 24) | 32'(target);
  endfunction

  localparam logic [31:0] UC_QUIESCE = 32'h9000_0000;
  localparam logic [31:0] UC_RELEASE = 32'ha000_0000;

  task automatic uc_load(int base, logic [31:0] words[$]);
    mc_write(REG_CTRL, 32'h2);
    mc_write(REG_UC_ADDR, 32'(base));
    foreach (words[i]) mc_write(REG_UC_DATA, words[i]);
    mc_write(REG_CTRL, 32'h0);
  endtask

  task automatic load_boot_image(string file);
    int fd;
    string line;
    logic [31:0] word;
    logic [31:0] words[$];
    fd = $fopen(file, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open the microcode image %s", file));
      return;
    end
    while (!$feof(fd)) begin
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
    uc_load(0, words);
  endtask

  // The PHY-update script precharges, acknowledges and then waits out the largest gap of a unit command,
  // because the unit may hand the bus back inside the gap of its last command. Its handshake limit is the
  // largest one, because a training window lasts far longer than a tracking round.
  task automatic load_phyupd_script();
    logic [31:0] w[$];
    w.push_back(UC_QUIESCE);
    w.push_back(uc_cmd(CMD_PREAB));
    w.push_back(uc_wreg(WREG_TIMEOUT, 24'hff_ffff));
    w.push_back(uc_phy(2, 0, ENTRY_PHYUPD + 4));
    w.push_back(uc_wait(int'(cfg.sp[0].t_cbt)));
    w.push_back(UC_RELEASE);
    w.push_back(32'h0);
    uc_load(ENTRY_PHYUPD, w);
  endtask

  // mode registers of a switch, MR12 and MR14 per channel and rank
  function automatic void push_mode_registers(int sp, ref logic [31:0] w[$]);
    int ma[5] = '{1, 2, 3, 11, 22};
    int op[NUM_SP][5] = '{'{8'h74, 8'h3f, 8'h31, 8'h04, 8'h00}, '{8'h34, 8'h1b, 8'h31, 8'h04, 8'h00},
                         '{8'h14, 8'h09, 8'h31, 8'h00, 8'h00}};
    for (int i = 0; i < 4; i++) w.push_back(uc_cmd(CMD_MRW, ma[i], op[sp][i]));
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!cfg.ranks[r]) continue;
        w.push_back(uc_cmd(CMD_MRW, 12, mr12[sp][c][r], 0, 1 << c, 1 << r));
        w.push_back(uc_cmd(CMD_MRW, 14, mr14[sp][c][r], 0, 1 << c, 1 << r));
      end
    end
    w.push_back(uc_cmd(CMD_MRW, ma[4], op[sp][4]));
  endfunction

  // switch script to one set point, alternating the two FSP sets as the boot image does
  task automatic load_switch_script(int sp);
    logic [31:0] w[$];
    int base;
    int refuse_at;
    int skip_at;
    int fsp0_at;
    int settle_at;
    int debt;
    base = ENTRY_FC[sp];
    w.push_back(UC_QUIESCE);
    refuse_at = w.size();
    w.push_back(uc_br(COND_SELF_REF, 0));
    w.push_back(uc_cmd(CMD_PREAB));
    debt = base + w.size();
    skip_at = w.size();
    w.push_back(uc_br(COND_DEBT, 0, 1));
    w.push_back(uc_cmd(CMD_REFAB));
    w.push_back(uc_br(COND_ALWAYS, debt));
    w[skip_at] |= 32'(base + w.size());
    w.push_back(uc_wreg(WREG_TIMEOUT, 4096));
    fsp0_at = w.size();
    w.push_back(uc_djnz(WREG_SCRATCH1, 0));

    // fsp 0 operating, the target goes to fsp 1
    w.push_back(uc_wreg(WREG_SCRATCH1, 1));
    w.push_back(uc_cmd(CMD_MRW, 13, 8'h40));
    push_mode_registers(sp, w);
    w.push_back(uc_cmd(CMD_MRW, 13, 8'hc0, 1));
    w.push_back(uc_phy(0, 0, ENTRY_ABORT));
    w.push_back(uc_wreg(WREG_SCRATCH1, 2));
    settle_at = w.size();
    w.push_back(uc_br(COND_ALWAYS, 0));

    // fsp 1 operating, the target goes to fsp 0
    w[fsp0_at] |= 32'(base + w.size());
    w.push_back(uc_wreg(WREG_SCRATCH1, 2));
    w.push_back(uc_cmd(CMD_MRW, 13, 8'h80));
    push_mode_registers(sp, w);
    w.push_back(uc_cmd(CMD_MRW, 13, 8'h00, 1));
    w.push_back(uc_phy(0, 0, ENTRY_ABORT));
    w.push_back(uc_wreg(WREG_SCRATCH1, 1));
    w[settle_at] |= 32'(base + w.size());
    w.push_back(uc_wait(TFC[sp]));
    w.push_back(UC_RELEASE);
    w.push_back(32'h0);
    w[refuse_at] |= 32'(base + w.size());
    w.push_back(UC_RELEASE);
    w.push_back(32'h1);
    if (w.size() > 64) tb_error($sformatf("switch script to set point %0d has %0d words", sp, w.size()));
    uc_load(base, w);
  endtask

  task automatic wait_seq_idle(longint limit = 200000);
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      cycles(16);
      mc_read(REG_STATUS, status);
      if (status[3]) begin
        tb_error($sformatf("sequencer halted at pc %0d", status[25:16]));
        return;
      end
    end while (!status[2] && cycle - start < limit);
    if (!status[2]) tb_error($sformatf("sequencer not idle after %0d cycles", limit));
  endtask

  // sweeps wide enough for every eye and edge of the channel model
  function automatic void sweep_cfg();
    cfg.def_ca = 128;
    cfg.def_cs = 128;
    cfg.def_gate = 100;
    cfg.def_rd_dqs = 0;
    cfg.def_dq = 125;
    cfg.def_wr_dqs = 64;
    cfg.sweep[STEP_CBT] = '{code_start: 60, code_end: 200, code_step: 1, vref_en: 1, vref_start: 30,
                            vref_end: 90, vref_step: 20, repeats: 1, min_width: 8, edge_zeros: 4, edge_offset: 0};
    cfg.sweep[STEP_WL] = '{code_start: 0, code_end: 255, code_step: 1, vref_en: 0, vref_start: 0, vref_end: 0,
                           vref_step: 1, repeats: 1, min_width: 8, edge_zeros: 4, edge_offset: 0};
    cfg.sweep[STEP_GATE] = '{code_start: 0, code_end: 200, code_step: 1, vref_en: 0, vref_start: 0, vref_end: 0,
                             vref_step: 1, repeats: 1, min_width: 8, edge_zeros: 4, edge_offset: 8'(-2)};
    cfg.sweep[STEP_RDEYE] = '{code_start: 50, code_end: 210, code_step: 1, vref_en: 1, vref_start: 80,
                              vref_end: 176, vref_step: 32, repeats: 1, min_width: 8, edge_zeros: 4, edge_offset: 0};
    cfg.sweep[STEP_WREYE] = '{code_start: 50, code_end: 210, code_step: 1, vref_en: 1, vref_start: 20,
                              vref_end: 100, vref_step: 40, repeats: 1, min_width: 8, edge_zeros: 4, edge_offset: 0};
  endfunction

  // power-up of the unit, default fill, configuration, controller initialization
  task automatic power_up();
    logic [31:0] id;
    logic [31:0] st;
    tb_sys.trn_rst_n = 0;
    tb_sys.rst_n = 0;
    map_cfg_reset();
    for (int sp = 0; sp < NUM_SP; sp++) tim_bank[sp] = profile(0);
    active_sp = 0;
    if (!$value$plusargs("MODEL_SEED=%d", model_seed)) model_seed = $urandom();
    tb_sys.u_phy.set_seed(model_seed);
    $display("channel model seed %0d", model_seed);
    for (int sp = 0; sp < NUM_SP; sp++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          mr12[sp][c][r] = 8'h4d;
          mr14[sp][c][r] = 8'h4d;
        end
      end
    end
    cycles(8);

    // unit first, with the controller held in reset
    tb_sys.trn_rst_n <= 1;
    cycles(2);
    while (tb_sys.mc_init_complete !== 1'b1) cycles(1);
    trn_read(R_ID, id);
    if (id !== TRN_ID) tb_error($sformatf("unit ID reads %h", id));
    trn_write(R_DEF0, {cfg.def_gate, cfg.def_wr_dqs, cfg.def_cs, cfg.def_ca});
    trn_write(R_DEF1, {cfg.def_vref_dq, cfg.def_rd_vref, cfg.def_dq, cfg.def_rd_dqs});
    trn_write(R_DEF2, {24'd0, cfg.def_vref_ca});
    trn_command(CMD_FILL);
    trn_wait_low(ST_FILL_BUSY, 2000, "default fill", 4);
    trn_read(R_STATUS, st);
    if (st[9:8] !== 2'd0) tb_error($sformatf("active set point %0d after the default fill", st[9:8]));
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        tb_codes_t seen;
        seen = port_codes(c, r);
        if (seen.ca !== cfg.def_ca || seen.cs !== cfg.def_cs || seen.wr_dqs !== {LANES{cfg.def_wr_dqs}}
            || seen.gate !== {LANES{cfg.def_gate}} || seen.rd_dqs !== {LANES{cfg.def_rd_dqs}}
            || seen.rd_vref !== {LANES{cfg.def_rd_vref}} || seen.rd_dq !== {LANES * LANE_BITS{cfg.def_dq}}
            || seen.wr_dq !== {LANES * LANE_BITS{cfg.def_dq}})
          tb_error($sformatf("ch%0d rank %0d: codes after the default fill are not the DEF codes", c, r));
      end
    end
    scale_cfg();
    program_trn(cfg);
    trn_write(R_IRQ_ENABLE, IRQ_ROUND);
    note("unit filled and configured");

    // controller and its initialization, which brings the phy to set point 0 through the unit
    tb_sys.rst_n <= 1;
    cycles(4);
    mc_init();
  endtask

  task automatic mc_init();
    logic [TBANK_WORDS-1:0][31:0] words;
    mc_write(REG_DEV, {19'd0, 5'd16, 5'd0, 1'b0, cfg.byte_mode, cfg.ranks[1]});

    // two ranks told apart by address bit 15, so the traffic span reaches both
    if (cfg.ranks[1]) begin
      mc_write(REG_CAPACITY, 32'h0000_1000);
      mc_write(REG_MAP1, {2'd0, 5'd16, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11});
      mc_write(REG_MAP2, {2'd0, 5'd22, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17});
      mc_write(REG_MAP3, {2'd0, 5'd28, 5'd27, 5'd26, 5'd25, 5'd24, 5'd23});
      mc_write(REG_MAP4, {7'd0, 5'd0, 5'd10, 5'd9, 5'd8, 5'd7});
    end
    load_boot_image("dv/tests/cases/boot.hex");
    load_phyupd_script();
    for (int sp = 1; sp < NUM_SP; sp++) begin
      words = tbank_words(profile(sp));
      mc_write(REG_CTRL, 32'h2);
      for (int w = 0; w < TBANK_WORDS; w++) begin
        mc_write(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), words[w]);
      end
      tim_bank[sp] = profile(sp);
    end
    mc_write(REG_SEQ_START, 32'(ENTRY_INIT));
    mc_write(REG_SEQ_ENTRY01, {6'd0, 10'(ENTRY_FC[1]), 6'd0, 10'(ENTRY_FC[0])});
    mc_write(REG_SEQ_ENTRY2U, {6'd0, 10'(ENTRY_PHYUPD), 6'd0, 10'(ENTRY_FC[2])});
    mc_write(REG_CTRL, 32'h0);
    mc_write(REG_IRQ_ENABLE, 32'h1f);
    mc_write(REG_SEQ_CTRL, 32'h1);
    wait_seq_idle();
    if (tb_sys.clock_sp !== 2'd0) tb_error($sformatf("clock at set point %0d after initialization", tb_sys.clock_sp));
    note("controller initialized");
  endtask

  `include "sys_tb_flow.svh"
  `include "sys_tb_tests.svh"

  initial begin
    int data_errors;
    int rank_count;
    int byte_dies;
    ref_model = new();
    map_cfg_reset();
    for (int sp = 0; sp < NUM_SP; sp++) tim_bank[sp] = profile(0);
    cfg = reset_cfg();
    sweep_cfg();

    // dies and ranks
    if (!$value$plusargs("RANKS=%d", rank_count)) rank_count = 1;
    if (!$value$plusargs("BYTE=%d", byte_dies)) byte_dies = 0;
    cfg.ranks = (rank_count == 2) ? 2'b11 : 2'b01;
    cfg.byte_mode = 1'(byte_dies);
    dev_cfg.byte_mode = 1'(byte_dies);
    $display("%0d rank(s) of %s dies", rank_count, byte_dies ? "byte-mode" : "x16");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sys_bringup";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
    run_test(test_name);
    cycles(20);
    if (model_violations != 0) tb_error($sformatf("%0d violations reported by the channel, device and timing models",
                                                  model_violations));
    if (tb_sys.u_mc_apb.errors + tb_sys.u_trn_apb.errors != 0) tb_error("APB accesses without pready");
    switch_budgets(0, "all");
    for (int sp = 0; sp < NUM_SP; sp++) begin
      foreach (tb_sys.osc_runs[i]) begin
        if (tb_sys.osc_run_sp[i] != sp) continue;
        $display("MEASURE osc_run_start_to_stop_sp%0d %0d cycles, OSC_RUN %0d", sp, tb_sys.osc_runs[i],
                 cfg.sp[sp].osc_run);
        break;
      end
    end
    $display("MEASURE write_code_changes_in_mission %0d", tb_sys.wr_code_changes);
    $display("mission path: %0d channel cycles compared, %0d differ", tb_sys.mission_cycles, tb_sys.mission_mismatch);
    figure("mission_added_cycles", tb_sys.mission_lag_max, 0);
    data_errors = errors_of_kind[ERR_DATA];
    $display("summary: %0d reads, %0d writes, %0d bytes checked, %0d data errors, %0d cycles", ref_model.reads_done,
             ref_model.writes_done, ref_model.bytes_checked, data_errors, cycle);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  // watchdog
  always @(posedge tb_sys.clk) begin
    if (cycle > watchdog_cycles) begin
      ref_model.report_open();
      $fatal(1, "TEST %s: watchdog after %0d cycles", test_name, watchdog_cycles);
    end
  end

endmodule
