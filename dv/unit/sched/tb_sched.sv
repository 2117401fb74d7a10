module tb_sched;
  import fly_pkg::*;

  localparam int ROWS = 3;

  logic clk;
  logic rst_n;
  logic phy_cmd_valid;
  phy_cmd_t phy_cmd;

  fly_cfg_if u_cfg ();
  fly_qs_if u_qs ();
  fly_issue_if u_issue ();
  fly_ref_if u_ref ();
  fly_seq_if u_seq ();

  fly_sched #(
      .CH(0)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (u_cfg),
      .qs           (u_qs),
      .issue        (u_issue),
      .refr         (u_ref),
      .seq          (u_seq),
      .phy_cmd_valid(phy_cmd_valid),
      .phy_cmd      (phy_cmd)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // test selection
  string test_name;
  int    seed;
  int    errors;
  int    cycle;
  int    run_cycles;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // configuration, test-plan profile of set point 0
  timing_t tim;
  cfg_t    cfg;
  logic    derate;

  initial begin
    tim = '0;
    tim.rcd = 10;
    tim.rp_pb = 10;
    tim.rp_ab = 12;
    tim.ras = 23;
    tim.rc = 33;
    tim.rrd = 4;
    tim.faw = 22;
    tim.rtp = 4;
    tim.wtp = 16;
    tim.wtr = 14;
    tim.rtw = 10;
    tim.ccd = 2;
    tim.ccdmw = 8;
    tim.rtrs = 3;
    tim.pbr2pbr = 48;
    tim.pbr2act = 4;
    tim.xp = 4;
    tim.cke = 4;
    tim.mrr = 4;
    tim.mrw = 5;
    tim.rfc_ab = 150;
    tim.rfc_pb = 75;
    tim.xsr = 154;
    tim.zqcal = 534;
    tim.zqlat = 16;
    tim.rddata_en = 8;
    tim.wrlat = 5;
    tim.rdlat = 4;
    tim.refi = 2082;
    tim.refi_pb = 260;
    tim.d_rcd = 1;
    tim.d_ras = 1;
    tim.d_rp = 1;
    tim.d_rc = 1;
    tim.d_rrd = 1;
    cfg = '0;
    cfg.traffic_en = 1'b1;
    cfg.two_ranks = 1'b1;
    cfg.age_cap = 256;
    cfg.wr_hi = 12;
    cfg.wr_lo = 4;
    cfg.idle_close = 64;
    derate = 1'b0;
  end

  assign u_cfg.tim = tim;
  assign u_cfg.cfg = cfg;
  assign u_cfg.active_sp = '0;
  assign u_ref.derate = derate;

  // strobes sampled before the edge that acts on them
  logic                     s_rd_issue;
  logic     [RDQ_IDX_W-1:0] s_rd_idx;
  logic                     s_wr_issue;
  logic     [WRQ_IDX_W-1:0] s_wr_idx;
  logic                     s_req_ack;
  logic                     s_cmd_valid;
  phy_cmd_t                 s_cmd;

  always @(negedge clk) begin
    s_rd_issue  = u_qs.rd_issue;
    s_rd_idx    = u_qs.rd_issue_idx;
    s_wr_issue  = u_qs.wr_issue;
    s_wr_idx    = u_qs.wr_issue_idx;
    s_req_ack   = u_ref.req_ack;
    s_cmd_valid = u_ref.cmd_valid;
    s_cmd       = u_ref.cmd;
  end

  // command queue model
  logic       [RDQ_DEPTH-1:0] rq_valid;
  rdq_entry_t                 rq_entry       [RDQ_DEPTH];
  longint                     rq_seq         [RDQ_DEPTH];
  int                         rq_born        [RDQ_DEPTH];
  logic       [WRQ_DEPTH-1:0] rq_dep         [RDQ_DEPTH];
  logic       [WRQ_DEPTH-1:0] wq_valid;
  logic       [WRQ_DEPTH-1:0] wq_live;
  wrq_entry_t                 wq_entry       [WRQ_DEPTH];
  longint                     wq_seq         [WRQ_DEPTH];
  int                         wq_born        [WRQ_DEPTH];
  int                         wq_wait_rd     [WRQ_DEPTH];
  longint                     next_seq;
  int                         rd_born_total;
  int                         rd_done_total;
  int                         wr_born_total;
  int                         wr_done_total;
  int                         hp_max_latency;
  int                         hp_limit;
  int                         hp_over;
  bit                         verbose;
  bit                         trace;
  bit                         hp_dep_seen    [RDQ_DEPTH];
  int                         rd_issue_cycle [RDQ_DEPTH];
  int                         wr_issue_cycle [WRQ_DEPTH];
  int                         be_max_latency;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      u_qs.rd_entry[i]         = rq_entry[i];
      u_qs.rd_entry[i].blocked = rq_dep[i] != '0;
      u_qs.rd_entry[i].old     = (cycle - rq_born[i]) > int'(cfg.age_cap);
      u_qs.rd_valid[i]         = rq_valid[i];
      for (int j = 0; j < RDQ_DEPTH; j++) begin
        u_qs.rd_older[i][j] = rq_valid[j] && (rq_seq[j] < rq_seq[i]);
      end
    end
    u_qs.wr_count = '0;
    u_qs.rd_hp_keep = '0;
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      u_qs.wr_entry[i]     = wq_entry[i];
      u_qs.wr_entry[i].old = (cycle - wq_born[i]) > int'(cfg.age_cap);
      u_qs.wr_valid[i]     = wq_valid[i];
      u_qs.wr_count        = u_qs.wr_count + (WRQ_IDX_W + 1)'(wq_live[i]);
      for (int j = 0; j < WRQ_DEPTH; j++) begin
        u_qs.wr_older[i][j] = wq_valid[j] && (wq_seq[j] < wq_seq[i]);
      end
    end
  end

  // generator knobs
  int rd_rate;
  int wr_rate;
  int hp_rate;
  int full_rate;
  bit gen_on;
  bit one_rank;
  bit one_row;

  function automatic dram_addr_t random_addr();
    dram_addr_t a;
    a.rank = one_rank ? '0 : RANK_W'($urandom_range(0, NUM_RANKS - 1));
    a.bank = BANK_W'($urandom_range(0, NUM_BANKS - 1));
    a.row  = one_row ? '0 : ROW_W'($urandom_range(0, ROWS - 1));
    a.col  = COL_W'($urandom_range(0, 3));
    return a;
  endfunction

  // expected commands one cycle after an issue strobe
  logic                     exp_valid;
  logic                     exp_fwd;
  phy_cmd_t                 exp_cmd;
  logic     [   PORT_W-1:0] exp_port;
  logic     [   SLOT_W-1:0] exp_slot;
  logic     [WRQ_IDX_W-1:0] exp_widx;

  task automatic queue_step();
    int free_rd;
    int free_wr;
    // issue events
    exp_valid = 1'b0;
    if (s_rd_issue) begin
      int i;
      i = int'(s_rd_idx);
      if (!rq_valid[i] || (rq_dep[i] != '0)) begin
        fail($sformatf("read issue of entry %0d that is not ready", i));
      end
      exp_valid = 1'b1;
      exp_fwd = rq_entry[i].fwd;
      exp_cmd = '0;
      exp_cmd.cmd = CMD_RD;
      exp_cmd.cs = NUM_RANKS'(1) << rq_entry[i].addr.rank;
      exp_cmd.bank = rq_entry[i].addr.bank;
      exp_cmd.col = rq_entry[i].addr.col;
      exp_port = rq_entry[i].port;
      exp_slot = rq_entry[i].slot;
      exp_widx = rq_entry[i].fwd_idx;
      if (rq_entry[i].hp) begin
        if (cycle - rq_born[i] > hp_max_latency) hp_max_latency = cycle - rq_born[i];
        if ((cycle - rq_born[i] > hp_limit) && (!hp_dep_seen[i] || verbose) && !u_seq.ref_hold) begin
          hp_over++;
          if (verbose)
            $display(
                "[%0d] hp read %0d waited %0d cycles (rank %0d bank %0d fwd %0d)",
                cycle,
                i,
                cycle - rq_born[i],
                rq_entry[i].addr.rank,
                rq_entry[i].addr.bank,
                rq_entry[i].fwd
            );
        end
      end else begin
        if (cycle - rq_born[i] > be_max_latency) be_max_latency = cycle - rq_born[i];
      end
      rq_valid[i] = 1'b0;
      rd_done_total++;
      rd_issue_cycle[i] = cycle;
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        if (wq_valid[w] && (wq_wait_rd[w] == i)) begin
          wq_entry[w].blocked = 1'b0;
          wq_wait_rd[w] = -1;
        end
      end
    end
    if (s_wr_issue) begin
      int w;
      w = int'(s_wr_idx);
      if (!wq_valid[w] || wq_entry[w].blocked) begin
        fail($sformatf("write issue of entry %0d that is not ready", w));
      end
      wr_issue_cycle[w] = cycle;
      exp_valid = 1'b1;
      exp_fwd = 1'b0;
      exp_cmd = '0;
      exp_cmd.cmd = wq_entry[w].full ? CMD_WR : CMD_MWR;
      exp_cmd.cs = NUM_RANKS'(1) << wq_entry[w].addr.rank;
      exp_cmd.bank = wq_entry[w].addr.bank;
      exp_cmd.col = wq_entry[w].addr.col;
      exp_widx = WRQ_IDX_W'(w);
      wq_valid[w] = 1'b0;
      wq_live[w] = 1'b0;
      wr_done_total++;
      for (int i = 0; i < RDQ_DEPTH; i++) begin
        rq_dep[i][w] = 1'b0;
      end
    end

    check_issue();
    if (!gen_on) return;

    // new write, promoted when a high-priority read waits on it
    free_wr = -1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (!wq_live[w] && (free_wr < 0)) free_wr = w;
    end
    if ((free_wr >= 0) && ($urandom_range(0, 99) < wr_rate)) begin
      wq_entry[free_wr] = '0;
      wq_entry[free_wr].addr = random_addr();
      wq_entry[free_wr].full = $urandom_range(0, 99) < full_rate;
      wq_valid[free_wr] = 1'b1;
      wq_live[free_wr] = 1'b1;
      wq_seq[free_wr] = next_seq++;
      wq_born[free_wr] = cycle;
      wr_born_total++;
    end

    // new read, forwarded from a full write or waiting on a partial one
    free_rd = -1;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      if (!rq_valid[i] && (free_rd < 0)) free_rd = i;
    end
    if ((free_rd >= 0) && ($urandom_range(0, 99) < rd_rate)) begin
      rdq_entry_t e;
      e = '0;
      e.addr = random_addr();
      e.port = PORT_W'($urandom_range(0, NUM_PORTS - 1));
      e.slot = SLOT_W'($urandom_range(0, SLOTS - 1));
      e.hp = $urandom_range(0, 99) < hp_rate;
      rq_dep[free_rd] = '0;
      hp_dep_seen[free_rd] = 0;
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        if (wq_valid[w] && (wq_entry[w].addr == e.addr)) begin
          if (wq_entry[w].full) begin
            e.fwd = 1'b1;
            e.fwd_idx = WRQ_IDX_W'(w);
            rq_dep[free_rd] = '0;
          end else begin
            e.fwd = 1'b0;
            rq_dep[free_rd][w] = 1'b1;
            hp_dep_seen[free_rd] = 1;
            if (e.hp) wq_entry[w].hp = 1'b1;
          end
        end
      end
      if (e.fwd) rq_dep[free_rd] = '0;
      rq_entry[free_rd] = e;
      rq_valid[free_rd] = 1'b1;
      rq_seq[free_rd]   = next_seq++;
      rq_born[free_rd]  = cycle;
      rd_born_total++;
    end
  endtask

  // the issue interface and phy command follow the strobes
  task automatic check_issue();
    if (exp_valid) begin
      if (exp_fwd) begin
        if (phy_cmd_valid) fail("phy command with a forward");
        if (!u_issue.valid || (u_issue.kind != TAG_FWD) || (u_issue.widx != exp_widx)
            || (u_issue.port != exp_port) || (u_issue.slot != exp_slot)) begin
          fail("forward tag mismatch");
        end
      end else begin
        if (!phy_cmd_valid || (phy_cmd.cmd != exp_cmd.cmd) || (phy_cmd.cs != exp_cmd.cs)
            || (phy_cmd.bank != exp_cmd.bank) || (phy_cmd.col != exp_cmd.col)) begin
          fail($sformatf(
               "cas mismatch: got %s cs %b bank %0d", phy_cmd.cmd.name(), phy_cmd.cs, phy_cmd.bank
               ));
        end
        if (!u_issue.valid || (u_issue.cmd != exp_cmd.cmd)) fail("issue tag missing");
        if ((exp_cmd.cmd == CMD_RD) && ((u_issue.kind != TAG_READ) || (u_issue.port != exp_port)
            || (u_issue.slot != exp_slot))) begin
          fail("read tag mismatch");
        end
        if ((exp_cmd.cmd != CMD_RD) && (u_issue.widx != exp_widx)) fail("write index mismatch");
      end
    end
  endtask

  // refresh unit model
  logic [NUM_RANKS-1:0] m_pd;
  logic [NUM_RANKS-1:0] m_sr;
  int                   ref_timer       [NUM_RANKS];
  int                   ref_debt        [NUM_RANKS];
  int                   idle_count      [NUM_RANKS];
  int                   poll_timer;
  int                   ref_wait;
  int                   ref_gap;
  int                   ref_issued;
  int                   refpb_issued;
  int                   mrr_seen;
  int                   pd_entries;
  bit                   per_bank;
  bit                   eager_force;
  int                   withdraw_rate;
  bit                   power_down_on;
  bit                   self_refresh_on;
  int                   sr_entries;
  int                   sr_time         [NUM_RANKS];
  int                   refi_tb;
  logic [   BANK_W-1:0] pb_next         [NUM_RANKS];

  assign u_ref.rank_pd = m_pd;
  assign u_ref.rank_sr = m_sr;

  task automatic refresh_step();
    // track the command stream
    if (s_cmd_valid) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (s_cmd.cs[r]) begin
          unique case (s_cmd.cmd)
            CMD_PDE: m_pd[r] = 1'b1;
            CMD_PDX: m_pd[r] = 1'b0;
            CMD_SRE: m_sr[r] = 1'b1;
            CMD_SRX: m_sr[r] = 1'b0;
            CMD_REFAB: begin
              ref_issued++;
              if (ref_debt[r] > 0) ref_debt[r]--;
            end
            CMD_REFPB: begin
              refpb_issued++;
              if (ref_debt[r] > 0) ref_debt[r]--;
            end
            default: ;
          endcase
        end
      end
    end

    // two quiet cycles after an acknowledge let the broadcast update the rank state
    if (s_req_ack) begin
      u_ref.req_valid = 1'b0;
      u_ref.req_forced = 1'b0;
      ref_wait = 0;
      ref_gap = 2;
    end

    for (int r = 0; r < NUM_RANKS; r++) begin
      ref_timer[r]++;
      if (ref_timer[r] >= refi_tb) begin
        ref_timer[r] = 0;
        ref_debt[r]++;
      end
      idle_count[r] = u_ref.rank_pending[r] ? 0 : idle_count[r] + 1;
    end
    poll_timer++;

    // unforced requests may be withdrawn
    if (u_ref.req_valid && !u_ref.req_forced && ($urandom_range(0, 99) < withdraw_rate)) begin
      u_ref.req_valid = 1'b0;
      ref_wait = 0;
      if (u_ref.req_cmd == CMD_PDE) pd_entries--;
      if (u_ref.req_cmd == CMD_SRE) sr_entries--;
    end

    if (ref_gap > 0) begin
      ref_gap--;
      return;
    end

    if (u_ref.req_valid) begin
      ref_wait++;
      if (eager_force && (ref_wait > 40)) u_ref.req_forced = 1'b1;
      return;
    end

    // next request: wake-up, refresh, poll, power-down
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (m_sr[r]) sr_time[r]++;
      if (u_ref.req_valid) break;
      if (m_sr[r]) begin
        if (!u_seq.ref_hold && (u_ref.rank_pending[r] || (sr_time[r] > 300))) begin
          u_ref.req_valid = 1'b1;
          u_ref.req_cmd   = CMD_SRX;
          u_ref.req_rank  = RANK_W'(r);
        end
      end else if (self_refresh_on && !m_pd[r] && !u_seq.ref_hold && (idle_count[r] > 60)
                   && (ref_debt[r] == 0)) begin
        u_ref.req_valid = 1'b1;
        u_ref.req_cmd = CMD_SRE;
        u_ref.req_rank = RANK_W'(r);
        sr_time[r] = 0;
        sr_entries++;
      end else if (m_pd[r] && (u_ref.rank_pending[r] || (ref_debt[r] > 0) || (poll_timer > 400))) begin
        u_ref.req_valid = 1'b1;
        u_ref.req_cmd   = CMD_PDX;
        u_ref.req_rank  = RANK_W'(r);
      end else if (!m_pd[r] && !u_seq.ref_hold && (ref_debt[r] > 0)) begin
        u_ref.req_valid = 1'b1;
        u_ref.req_cmd   = per_bank ? CMD_REFPB : CMD_REFAB;
        u_ref.req_rank  = RANK_W'(r);
        // prefer a bank of the round with no queued high-priority read
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (u_ref.bank_hp[r][pb_next[r]]) pb_next[r] = pb_next[r] + 1'b1;
        end
        u_ref.req_bank = pb_next[r];
        pb_next[r] = pb_next[r] + 1'b1;
        u_ref.req_forced = ref_debt[r] > 2;
      end else if (!m_pd[r] && (poll_timer > 400)) begin
        poll_timer = 0;
        u_ref.req_valid = 1'b1;
        u_ref.req_cmd = CMD_MRR;
        u_ref.req_rank = RANK_W'(r);
      end else if (power_down_on && !m_pd[r] && (idle_count[r] > 30) && !u_seq.quiesce_req) begin
        u_ref.req_valid = 1'b1;
        u_ref.req_cmd   = CMD_PDE;
        u_ref.req_rank  = RANK_W'(r);
        pd_entries++;
      end
    end
  endtask

  // sequencer model
  int grant_wait;
  int grant_max;
  int seq_mrr_seen;
  int switches;
  bit seq_run;

  task automatic seq_cmd_issue(input phy_cmd_t c);
    u_seq.cmd = c;
    u_seq.cmd_valid = 1'b1;
    grant_wait = 0;
    do begin
      @(negedge clk);
      grant_wait++;
    end while (!u_seq.cmd_issued && (grant_wait < 2000));
    if (!u_seq.cmd_issued) begin
      fail($sformatf("sequencer %s never issued", c.cmd.name()));
      $finish;
    end
    @(posedge clk);
    #1;
    u_seq.cmd_valid = 1'b0;
  endtask

  task automatic seq_switch();
    phy_cmd_t c;
    logic [NUM_RANKS-1:0] awake;
    @(posedge clk);
    #1;
    u_seq.ref_hold = 1'b1;
    grant_wait = 0;
    do begin
      @(negedge clk);
      grant_wait++;
    end while (u_seq.rfc_busy && (grant_wait < 1000));
    if (u_seq.rfc_busy) fail("rfc_busy stuck");
    @(posedge clk);
    #1;
    u_seq.quiesce_req = 1'b1;
    grant_wait = 0;
    do begin
      @(negedge clk);
      grant_wait++;
    end while (!u_seq.quiesce_gnt && (grant_wait < 1000));
    if (!u_seq.quiesce_gnt) begin
      fail("no quiesce grant");
      $finish;
    end
    @(posedge clk);
    #1;
    if (grant_wait > grant_max) grant_max = grant_wait;
    // ranks in self-refresh stay there and take no script command
    c = '0;
    c.cs = ~u_seq.rank_sr;
    awake = c.cs;
    if (awake == '0) begin
      u_seq.quiesce_req = 1'b0;
      u_seq.ref_hold = 1'b0;
      return;
    end
    c.cmd = CMD_PREAB;
    seq_cmd_issue(c);
    c.cmd = CMD_MRW;
    c.ma  = 6'd13;
    c.op  = 8'h40;
    seq_cmd_issue(c);
    c.cmd = CMD_MRR;
    c.cs  = awake[0] ? 2'b01 : 2'b10;
    c.ma  = 6'd8;
    seq_cmd_issue(c);
    c.cs  = awake;
    c.cmd = CMD_REFAB;
    seq_cmd_issue(c);
    c.cmd = CMD_MPC;
    c.op  = MPC_ZQCAL_START;
    seq_cmd_issue(c);
    c.op = MPC_ZQCAL_LATCH;
    seq_cmd_issue(c);
    repeat (3) @(posedge clk);
    #1;
    u_seq.quiesce_req = 1'b0;
    u_seq.ref_hold = 1'b0;
    switches++;
  endtask


  // timing monitor, from time stamps of the command stream
  localparam int NEVER = -100000;
  int t_act            [NUM_RANKS] [NUM_BANKS];
  int t_pre            [NUM_RANKS] [NUM_BANKS];
  int t_rd             [NUM_RANKS] [NUM_BANKS];
  int t_wr             [NUM_RANKS] [NUM_BANKS];
  int t_refpb          [NUM_RANKS] [NUM_BANKS];
  int t_faw            [NUM_RANKS] [        4];
  int t_preab          [NUM_RANKS];
  int t_refab          [NUM_RANKS];
  int t_refpb_any      [NUM_RANKS];
  int t_act_any        [NUM_RANKS];
  int t_pdx            [NUM_RANKS];
  int t_pde            [NUM_RANKS];
  int t_sre            [NUM_RANKS];
  int t_srx            [NUM_RANKS];
  int t_mrr            [NUM_RANKS];
  int t_mrw            [NUM_RANKS];
  int t_zqs            [NUM_RANKS];
  int t_zql            [NUM_RANKS];
  int t_rd_rank        [NUM_RANKS];
  int t_wr_rank        [NUM_RANKS];
  int t_rd_ch;
  int t_fwd_ch;
  bit open_m           [NUM_RANKS] [NUM_BANKS];
  bit pd_m             [NUM_RANKS];
  bit sr_m             [NUM_RANKS];
  int cmd_count        [    cmd_e];
  int wake_count;
  bit traffic_off_prev;
  bit traffic_off_seen;
  int cas_cycles;
  int busy_from;

  // A rise of derate reaches the timers at the next edge, and a command is picked an edge before it issues, so
  // derated spacing is asked for from the third edge after the rise and no longer once derate falls.
  logic [2:0] derate_hist;

  always @(posedge clk) derate_hist <= {derate_hist[1:0], derate};

  function automatic int d(input int base, input int add);
    return (derate && derate_hist[2]) ? base + add : base;
  endfunction

  task automatic need(input int now, input int since, input int gap, input string what);
    if (now < since + gap) begin
      fail($sformatf("%s violated: %0d cycles, need %0d", what, now - since, gap));
    end
  endtask

  task automatic monitor_reset();
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        t_act[r][b] = NEVER;
        t_pre[r][b] = NEVER;
        t_rd[r][b] = NEVER;
        t_wr[r][b] = NEVER;
        t_refpb[r][b] = NEVER;
        open_m[r][b] = 0;
      end
      for (int k = 0; k < 4; k++) t_faw[r][k] = NEVER;
      t_preab[r] = NEVER;
      t_refab[r] = NEVER;
      t_refpb_any[r] = NEVER;
      t_act_any[r] = NEVER;
      t_pdx[r] = NEVER;
      t_pde[r] = NEVER;
      t_sre[r] = NEVER;
      t_srx[r] = NEVER;
      t_mrr[r] = NEVER;
      t_mrw[r] = NEVER;
      t_zqs[r] = NEVER;
      t_zql[r] = NEVER;
      t_rd_rank[r] = NEVER;
      t_wr_rank[r] = NEVER;
      pd_m[r] = 0;
      sr_m[r] = 0;
    end
    t_rd_ch  = NEVER;
    t_fwd_ch = NEVER;
  endtask

  task automatic monitor_step();
    int t;
    t = cycle;
    if (u_issue.valid && (u_issue.kind == TAG_MRR)) begin
      if (u_issue.mrr_dst == MRR_TO_SEQ) seq_mrr_seen++;
      else mrr_seen++;
    end
    if (u_issue.valid && (u_issue.kind == TAG_FWD)) begin
      need(t, t_fwd_ch, tim.ccd, "fwd after read");
      for (int q = 0; q < NUM_RANKS; q++) need(t, t_rd_rank[q], tim.ccd, "fwd after rd");
      t_fwd_ch = t;
    end
    if ((u_issue.valid && (u_issue.kind != TAG_MRR)) && traffic_off_seen) begin
      fail("traffic issued while traffic is disabled");
    end
    traffic_off_seen = !cfg.traffic_en && traffic_off_prev;
    traffic_off_prev = !cfg.traffic_en;
    if (!phy_cmd_valid) return;
    if (phy_cmd.cmd == CMD_ACT && !cfg.traffic_en && traffic_off_seen) begin
      fail("act while traffic is disabled");
    end
    if (trace) begin
      $display("[%0d] %s cs %b bank %0d row %0d", cycle, phy_cmd.cmd.name(), phy_cmd.cs,
               phy_cmd.bank, phy_cmd.row);
    end
    cmd_count[phy_cmd.cmd]++;
    if ((phy_cmd.cmd == CMD_PDX) && u_seq.quiesce_req) wake_count++;
    for (int r = 0; r < NUM_RANKS; r++) begin
      cmd_e c;
      int   b;
      if (!phy_cmd.cs[r]) continue;
      c = phy_cmd.cmd;
      b = int'(phy_cmd.bank);

      // rank state
      if (pd_m[r] && (c != CMD_PDX)) fail("command to a rank in power-down");
      if (sr_m[r] && (c != CMD_SRX)) fail("command to a rank in self-refresh");
      if (c == CMD_PDX) begin
        if (!pd_m[r]) fail("pdx to an active rank");
        need(t, t_pde[r], tim.cke, "cke (pde-pdx)");
      end
      if (c == CMD_SRX) begin
        if (!sr_m[r]) fail("srx outside self-refresh");
        need(t, t_sre[r], tim.cke, "cke (sre-srx)");
      end

      // any command to the rank
      need(t, t_refab[r], tim.rfc_ab, "rfc_ab");
      need(t, t_pdx[r], tim.xp, "xp");
      need(t, t_mrr[r], tim.mrr, "mrr");
      need(t, t_mrw[r], tim.mrw, "mrw");
      need(t, t_srx[r], tim.xsr, "xsr");
      need(t, t_zql[r], tim.zqlat, "zqlat");
      if ((c != CMD_PRE) && (c != CMD_PREAB) && (c != CMD_PDE) && (c != CMD_PDX)) begin
        need(t, t_preab[r], d(tim.rp_ab, tim.d_rp), "rp_ab");
      end

      unique case (c)
        CMD_ACT: begin
          if (open_m[r][b]) fail("act to an open bank");
          need(t, t_act[r][b], d(tim.rc, tim.d_rc), "rc");
          need(t, t_pre[r][b], d(tim.rp_pb, tim.d_rp), "rp_pb");
          need(t, t_act_any[r], d(tim.rrd, tim.d_rrd), "rrd");
          need(t, t_faw[r][3], tim.faw, "faw");
          need(t, t_refpb[r][b], tim.rfc_pb, "rfc_pb");
          need(t, t_refpb_any[r], tim.pbr2act, "pbr2act");
          open_m[r][b] = 1;
          t_act[r][b]  = t;
          t_act_any[r] = t;
          for (int k = 3; k > 0; k--) t_faw[r][k] = t_faw[r][k-1];
          t_faw[r][0] = t;
        end
        CMD_RD, CMD_WR, CMD_MWR: begin
          if (!open_m[r][b]) fail("cas to a closed bank");
          need(t, t_act[r][b], d(tim.rcd, tim.d_rcd), "rcd");
          for (int q = 0; q < NUM_RANKS; q++) begin
            need(t, t_rd_rank[q], tim.ccd, "ccd after rd");
            need(t, t_wr_rank[q], tim.ccd, "ccd after wr");
            if (q != r) begin
              need(t, t_rd_rank[q], tim.rtrs, "rtrs after rd");
              need(t, t_wr_rank[q], tim.rtrs, "rtrs after wr");
            end
          end
          if (c == CMD_RD) begin
            need(t, t_wr_rank[r], tim.wtr, "wtr");
            need(t, t_fwd_ch, tim.ccd, "rd after fwd");
            t_rd[r][b]   = t;
            t_rd_rank[r] = t;
          end else begin
            for (int q = 0; q < NUM_RANKS; q++) need(t, t_rd_rank[q], tim.rtw, "rtw");
            if (c == CMD_MWR) need(t, t_wr[r][b], tim.ccdmw, "ccdmw");
            t_wr[r][b]   = t;
            t_wr_rank[r] = t;
          end
          cas_cycles += 2;
        end
        CMD_PRE, CMD_PREAB: begin
          for (int k = 0; k < NUM_BANKS; k++) begin
            if ((c == CMD_PREAB) || (k == b)) begin
              if (open_m[r][k]) begin
                need(t, t_act[r][k], d(tim.ras, tim.d_ras), "ras");
                need(t, t_rd[r][k], tim.rtp, "rtp");
                need(t, t_wr[r][k], tim.wtp, "wtp");
              end
              open_m[r][k] = 0;
              if (c == CMD_PRE) t_pre[r][k] = t;
            end
          end
          if (c == CMD_PREAB) t_preab[r] = t;
        end
        CMD_REFAB, CMD_SRE: begin
          for (int k = 0; k < NUM_BANKS; k++) begin
            if (open_m[r][k]) fail("refresh or self-refresh with an open bank");
            need(t, t_pre[r][k], d(tim.rp_pb, tim.d_rp), "rp_pb before refab");
            need(t, t_refpb[r][k], tim.rfc_pb, "rfc_pb before refab");
          end
          if (c == CMD_REFAB) t_refab[r] = t;
          else begin
            t_sre[r] = t;
            sr_m[r]  = 1;
          end
        end
        CMD_REFPB: begin
          if (open_m[r][b]) fail("refpb to an open bank");
          need(t, t_pre[r][b], d(tim.rp_pb, tim.d_rp), "rp_pb before refpb");
          need(t, t_refpb[r][b], tim.rfc_pb, "rfc_pb");
          need(t, t_refpb_any[r], tim.pbr2pbr, "pbr2pbr");
          t_refpb[r][b]  = t;
          t_refpb_any[r] = t;
        end
        CMD_MRR: begin
          for (int q = 0; q < NUM_RANKS; q++) need(t, t_rd_rank[q], tim.ccd, "ccd before mrr");
          need(t, t_wr_rank[r], tim.wtr, "wtr before mrr");
          t_mrr[r] = t;
          t_rd_rank[r] = t;
        end
        CMD_MRW: t_mrw[r] = t;
        CMD_MPC: begin
          if (phy_cmd.op == MPC_ZQCAL_LATCH) begin
            need(t, t_zqs[r], tim.zqcal, "zqcal");
            t_zql[r] = t;
          end else begin
            t_zqs[r] = t;
          end
          t_mrw[r] = t;
        end
        CMD_PDE: begin
          t_pde[r] = t;
          pd_m[r]  = 1;
        end
        CMD_PDX: begin
          t_pdx[r] = t;
          pd_m[r]  = 0;
        end
        CMD_SRX: begin
          t_srx[r] = t;
          sr_m[r]  = 0;
        end
        default: fail("unexpected command code");
      endcase
    end
  endtask

  // main loop
  always @(posedge clk) begin
    #1;
    if (!rst_n) begin
      cycle = 0;
    end else begin
      cycle = cycle + 1;
      monitor_step();
      queue_step();
      refresh_step();
    end
  end

  task automatic reset_models();
    rq_valid = '0;
    wq_valid = '0;
    wq_live  = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rq_entry[i] = '0;
      rq_seq[i]   = 0;
      rq_born[i]  = 0;
      rq_dep[i]   = '0;
      rd_issue_cycle[i] = -1;
    end
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      wq_entry[w] = '0;
      wq_seq[w]   = 0;
      wq_born[w]  = 0;
      wq_wait_rd[w] = -1;
      wr_issue_cycle[w] = -1;
    end
    next_seq = 1;
    u_ref.req_valid = 1'b0;
    u_ref.req_cmd = CMD_NOP;
    u_ref.req_rank = '0;
    u_ref.req_bank = '0;
    u_ref.req_forced = 1'b0;
    m_pd = '0;
    m_sr = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      ref_timer[r] = r * 37;
      ref_debt[r] = 0;
      sr_time[r] = 0;
      idle_count[r] = 0;
      pb_next[r] = '0;
    end
    poll_timer = 0;
    ref_wait = 0;
    ref_gap = 0;
    u_seq.ref_hold = 1'b0;
    u_seq.quiesce_req = 1'b0;
    u_seq.cmd_valid = 1'b0;
    u_seq.cmd = '0;
    monitor_reset();
  endtask

  task automatic wait_drained(input int limit);
    int n;
    n = 0;
    while (((rq_valid != '0) || (wq_valid != '0)) && (n < limit)) begin
      @(posedge clk);
      n++;
    end
    if ((rq_valid != '0) || (wq_valid != '0)) begin
      fail($sformatf("queue not drained after %0d cycles: rd %h wr %h", limit, rq_valid, wq_valid));
    end
  endtask

  // single read to a precharged bank: act two edges after the entry
  task automatic test_latency();
    int t0;
    int act_at;
    int rd_at;
    repeat (40) @(posedge clk);
    #2;
    rq_entry[0] = '0;
    rq_entry[0].addr.bank = 3'd2;
    rq_entry[0].addr.row = 18'd5;
    rq_entry[0].slot = 4'd7;
    rq_valid[0] = 1'b1;
    rq_seq[0] = next_seq++;
    rq_born[0] = cycle;
    t0 = 0;
    act_at = -1;
    rd_at = -1;
    for (int k = 1; k <= 30; k++) begin
      @(posedge clk);
      #2;
      if (phy_cmd_valid && (phy_cmd.cmd == CMD_ACT) && (act_at < 0)) act_at = k - t0;
      if (phy_cmd_valid && (phy_cmd.cmd == CMD_RD) && (rd_at < 0)) rd_at = k - t0;
    end
    $display("latency: entry to act %0d edges, act to rd %0d cycles", act_at, rd_at - act_at);
    if (act_at != 2) fail($sformatf("entry to act took %0d edges, expected 2", act_at));
    if (rd_at - act_at != int'(tim.rcd)) begin
      fail($sformatf("act to rd took %0d cycles, expected rcd %0d", rd_at - act_at, tim.rcd));
    end
  endtask

  // A read to a precharged bank whose ACT no rule holds back opens its row two edges after it enters, also
  // when it enters just as a RD to another bank of the rank issues.
  task automatic test_act_after_cas();
    int act_at;
    repeat (40) @(posedge clk);
    #2;
    rq_entry[0] = '0;
    rq_entry[0].addr.bank = 3'd1;
    rq_entry[0].addr.row = 18'd5;
    rq_entry[0].slot = 4'd6;
    rq_valid[0] = 1'b1;
    rq_seq[0] = next_seq++;
    rq_born[0] = cycle;
    for (int k = 0; k < 60 && !(phy_cmd_valid && phy_cmd.cmd == CMD_RD); k++) begin
      @(posedge clk);
      #2;
    end
    if (!(phy_cmd_valid && phy_cmd.cmd == CMD_RD)) fail("first read did not issue");

    rq_entry[1] = '0;
    rq_entry[1].addr.bank = 3'd2;
    rq_entry[1].addr.row = 18'd7;
    rq_entry[1].slot = 4'd7;
    rq_valid[1] = 1'b1;
    rq_seq[1] = next_seq++;
    rq_born[1] = cycle;
    act_at = -1;
    for (int k = 1; k <= 30; k++) begin
      @(posedge clk);
      #2;
      if (phy_cmd_valid && (phy_cmd.cmd == CMD_ACT) && (phy_cmd.bank == 3'd2) && (act_at < 0)) act_at = k;
    end
    $display("act after cas: entry to act %0d edges", act_at);
    if (act_at != 2) fail($sformatf("entry to act took %0d edges, expected 2", act_at));
  endtask

  // streaming row hits: one cas every two cycles
  task automatic test_stream();
    int start;
    int cas0;
    one_rank = 1;
    rd_rate = 100;
    wr_rate = 0;
    hp_rate = 0;
    gen_on = 1;
    start = cycle;
    cas0 = cas_cycles;
    repeat (2000) @(posedge clk);
    gen_on = 0;
    $display("stream: data bus busy %0d of %0d cycles", cas_cycles - cas0, cycle - start);
    wait_drained(3000);
  endtask

  // insert one read at the next free entry
  task automatic put_read(input dram_addr_t a, input bit hp, output int idx);
    idx = -1;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      if (!rq_valid[i] && (idx < 0)) idx = i;
    end
    if (idx < 0) return;
    rq_entry[idx] = '0;
    rq_entry[idx].addr = a;
    rq_entry[idx].hp = hp;
    rq_entry[idx].slot = SLOT_W'(idx);
    rq_dep[idx] = '0;
    hp_dep_seen[idx] = 0;
    rq_valid[idx] = 1'b1;
    rq_seq[idx] = next_seq++;
    rq_born[idx] = cycle;
    rd_born_total++;
  endtask

  // an over-age best-effort read behind a stream of high-priority row hits
  task automatic test_escape();
    dram_addr_t a;
    int be_idx;
    int dummy;
    int waited;
    cfg.age_cap = 40;
    repeat (20) @(posedge clk);
    #2;
    a = '0;
    a.row = 18'd1;
    put_read(a, 1'b0, be_idx);
    waited = 0;
    while (rq_valid[be_idx] && (waited < 2000)) begin
      int hp_count;
      hp_count = 0;
      for (int i = 0; i < RDQ_DEPTH; i++) hp_count += int'(rq_valid[i] && rq_entry[i].hp);
      if (hp_count < 4) begin
        a = '0;
        a.col = COL_W'($urandom_range(0, 3));
        put_read(a, 1'b1, dummy);
      end
      @(posedge clk);
      #2;
      waited++;
    end
    $display("escape: over-age read served after %0d cycles", waited);
    if (rq_valid[be_idx]) fail("over-age read starved by high-priority hits");
    else if (waited > int'(cfg.age_cap) + 200) fail("over-age read took too long");
    wait_drained(500);
  endtask

  // insert one write at the next free entry, waiting on a queued read of its chunk
  task automatic put_write(input dram_addr_t a, input int wait_rd, output int idx);
    idx = -1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (!wq_live[w] && (idx < 0)) idx = w;
    end
    if (idx < 0) return;
    wq_entry[idx] = '0;
    wq_entry[idx].addr = a;
    wq_entry[idx].full = 1'b1;
    wq_entry[idx].blocked = wait_rd >= 0;
    wq_wait_rd[idx] = wait_rd;
    wq_valid[idx] = 1'b1;
    wq_live[idx] = 1'b1;
    wq_seq[idx] = next_seq++;
    wq_born[idx] = cycle;
    wr_issue_cycle[idx] = -1;
    wr_born_total++;
  endtask

  // an over-age write that waits on a high-priority read of its chunk, which
  // waits behind a stream of high-priority row hits: the write must not start
  // an age escape, which would hold back the reads ahead of it
  task automatic test_escape_blocked();
    dram_addr_t a;
    int hp_put;
    int wait_idx;
    int wr_idx;
    int dummy;
    int last_cas;
    int gap_max;
    int k;
    cfg.age_cap = 20;
    repeat (20) @(posedge clk);
    #2;
    hp_put = 0;
    wait_idx = -1;
    wr_idx = -1;
    last_cas = cycle;
    gap_max = 0;
    for (k = 0; k < 600; k++) begin
      int hp_count;
      hp_count = 0;
      for (int i = 0; i < RDQ_DEPTH; i++) hp_count += int'(rq_valid[i] && rq_entry[i].hp);
      if ((hp_count < 4) && (hp_put < 80)) begin
        a = '0;
        a.col = COL_W'(hp_put % 4);
        put_read(a, 1'b1, dummy);
        hp_put++;
        // a read of another row waits for the stream's row hits, and the write
        // waits on it
        if (hp_put == 10) begin
          a.row = 18'd5;
          put_read(a, 1'b1, wait_idx);
          put_write(a, wait_idx, wr_idx);
        end
      end
      @(posedge clk);
      #2;
      if (s_rd_issue) begin
        if ((cycle - last_cas) > gap_max) gap_max = cycle - last_cas;
        last_cas = cycle;
      end
      if ((hp_put == 80) && (rq_valid == '0) && (wq_valid == '0)) break;
    end
    // the queue model fails a write that issues while it waits
    $display("escape blocked: write at %0d, longest gap between reads %0d", wr_issue_cycle[wr_idx],
             gap_max);
    if ((rq_valid != '0) || (wq_valid != '0)) fail("queue not drained: age escape deadlock");
    // the row change for the last read costs a row cycle, the other gaps are short
    if (gap_max > 2 + int'(tim.rc) + int'(tim.rcd)) fail("high-priority reads held back");
  endtask

  // a write turn in which every queued write waits on a read: the turn must
  // end so that the reads they wait on can issue
  task automatic test_turn_blocked();
    dram_addr_t a;
    int rd_idx[12];
    int wr_idx[14];
    int n;
    int stuck;
    int stuck_max;
    repeat (20) @(posedge clk);
    #2;
    // two free writes and twelve that wait on reads, over WR_HI together
    for (int k = 0; k < 12; k++) begin
      a = '0;
      a.bank = 3'd2;
      a.row = 18'd1;
      a.col = COL_W'(k);
      put_read(a, 1'b0, rd_idx[k]);
    end
    for (int k = 0; k < 2; k++) begin
      a = '0;
      a.bank = 3'd4;
      a.col = COL_W'(k);
      put_write(a, -1, wr_idx[k]);
    end
    for (int k = 0; k < 12; k++) begin
      a = '0;
      a.bank = 3'd2;
      a.row = 18'd1;
      a.col = COL_W'(k);
      put_write(a, rd_idx[k], wr_idx[k+2]);
    end
    n = 0;
    stuck = 0;
    stuck_max = 0;
    while (((rq_valid != '0) || (wq_valid != '0)) && (n < 1000)) begin
      bit all_blocked;
      @(posedge clk);
      #2;
      n++;
      all_blocked = wq_valid != '0;
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        if (wq_valid[w] && !wq_entry[w].blocked) all_blocked = 0;
      end
      stuck = (dut.write_turn && all_blocked) ? stuck + 1 : 0;
      if (stuck > stuck_max) stuck_max = stuck;
    end
    $display("turn blocked: drained after %0d cycles, free writes at %0d and %0d, first read at %0d",
             n, wr_issue_cycle[wr_idx[0]], wr_issue_cycle[wr_idx[1]], rd_issue_cycle[rd_idx[0]]);
    $display("turn blocked: write turn held for %0d cycles with every write blocked", stuck_max);
    if ((rq_valid != '0) || (wq_valid != '0)) fail("queue not drained: write turn stuck");
    // reads issue by their turn, long before any entry reaches the age cap
    if (n >= int'(cfg.age_cap)) fail("reads waited for the age cap");
    // the turn sees a blocked queue two edges after the last free write issues
    if (stuck_max > 3) fail("write turn kept with every queued write blocked");
    for (int k = 0; k < 12; k++) begin
      if ((rd_issue_cycle[rd_idx[k]] < 0) || (wr_issue_cycle[wr_idx[k+2]] < rd_issue_cycle[rd_idx[k]])) begin
        fail($sformatf("write %0d issued before the read it waits on", k));
      end
    end
  endtask

  // a high-priority read to another row of a bank that best-effort hits stream to
  task automatic test_hp_conflict();
    dram_addr_t a;
    int hp_idx;
    int dummy;
    int waited;
    int limit;
    limit = 2 + int'(tim.rc) + int'(tim.rcd) + 16;
    repeat (20) @(posedge clk);
    #2;
    for (int k = 0; k < 200; k++) begin
      int be_count;
      be_count = 0;
      for (int i = 0; i < RDQ_DEPTH; i++) be_count += int'(rq_valid[i] && !rq_entry[i].hp);
      if (be_count < 8) begin
        a = '0;
        a.col = COL_W'($urandom_range(0, 3));
        put_read(a, 1'b0, dummy);
      end
      if (k == 100) begin
        a = '0;
        a.row = 18'd2;
        put_read(a, 1'b1, hp_idx);
        waited = 0;
      end
      @(posedge clk);
      #2;
      if ((k >= 100) && rq_valid[hp_idx]) waited++;
    end
    $display("hp conflict: served after %0d cycles, limit %0d", waited, limit);
    if (rq_valid[hp_idx] || (waited > limit)) fail("high-priority read behind streaming row hits");
    wait_drained(500);
  endtask

  // reset in mid-traffic, then a read in the first cycle after it
  task automatic test_reset();
    dram_addr_t a;
    int idx;
    int act_at;
    refi_tb = 700;
    rd_rate = 45;
    wr_rate = 25;
    hp_rate = 8;
    full_rate = 70;
    power_down_on = 1;
    gen_on = 1;
    repeat (1500) @(posedge clk);
    #2;
    gen_on = 0;
    rst_n  = 1'b0;
    #1;
    if (phy_cmd_valid || u_issue.valid) fail("command output in the cycle reset rises");
    repeat (4) begin
      @(posedge clk);
      #2;
      if (phy_cmd_valid || u_issue.valid || u_qs.rd_issue || u_qs.wr_issue || u_ref.req_ack
          || u_seq.quiesce_gnt || u_seq.cmd_issued) begin
        fail("output active during reset");
      end
    end
    reset_models();
    rst_n = 1'b1;
    a = '0;
    a.bank = 3'd6;
    a.row = 18'd9;
    put_read(a, 1'b0, idx);
    act_at = -1;
    for (int k = 1; k <= 20; k++) begin
      @(posedge clk);
      #2;
      if (phy_cmd_valid && (phy_cmd.cmd == CMD_ACT) && (act_at < 0)) act_at = k;
    end
    $display("reset: act %0d edges after the first cycle out of reset", act_at);
    if (act_at != 2) fail("first read after reset not activated in two edges");
    wait_drained(500);
  endtask

  // a bank left open is closed after the idle time
  task automatic test_idle_close();
    dram_addr_t a;
    int idx;
    int cas_at;
    int pre_at;
    cfg.idle_close = 50;
    repeat (20) @(posedge clk);
    #2;
    a = '0;
    a.bank = 3'd5;
    put_read(a, 1'b0, idx);
    cas_at = -1;
    pre_at = -1;
    for (int k = 0; k < 200; k++) begin
      @(posedge clk);
      #2;
      if (phy_cmd_valid && (phy_cmd.cmd == CMD_RD)) cas_at = k;
      if (phy_cmd_valid && (phy_cmd.cmd == CMD_PRE) && (phy_cmd.bank == 3'd5)) pre_at = k;
    end
    $display("idle close: pre %0d cycles after the last cas", pre_at - cas_at);
    if ((pre_at < 0) || (pre_at - cas_at < int'(cfg.idle_close))
        || (pre_at - cas_at > int'(cfg.idle_close) + 4)) begin
      fail("idle close missed its time");
    end
  endtask

  // queued traffic waits while traffic is disabled, refresh goes on
  task automatic test_traffic_off();
    int ref0;
    refi_tb = 300;
    cfg.traffic_en = 1'b0;
    rd_rate = 30;
    wr_rate = 20;
    hp_rate = 10;
    full_rate = 60;
    gen_on = 1;
    ref0 = ref_issued;
    repeat (3000) @(posedge clk);
    gen_on = 0;
    if (rd_done_total + wr_done_total != 0) fail("traffic issued while disabled");
    if (ref_issued == ref0) fail("no refresh while traffic is disabled");
    #2;
    cfg.traffic_en = 1'b1;
    wait_drained(5000);
    $display("traffic off: %0d reads and %0d writes after enable, %0d refreshes", rd_done_total,
             wr_done_total, ref_issued - ref0);
  endtask

  // a forced mr4 poll raised under a stream of full writes to both ranks
  task automatic test_poll_writes();
    int raised;
    int acked;
    int writes_before;
    int writes_during;
    int stream_start;
    int limit;
    rd_rate = 0;
    wr_rate = 100;
    hp_rate = 0;
    full_rate = 100;
    one_row = 1;
    gen_on = 1;
    for (int k = 0; k < 4; k++) begin
      stream_start = wr_done_total;
      repeat (300) @(posedge clk);
      // the queue must keep the data bus busy with writes
      if (wr_done_total - stream_start < 100) fail("write stream too thin");
      wait ((!u_ref.req_valid) && (ref_gap == 0));
      @(posedge clk);
      #2;
      poll_timer = 0;
      u_ref.req_valid = 1'b1;
      u_ref.req_cmd = CMD_MRR;
      u_ref.req_rank = RANK_W'(k % NUM_RANKS);
      u_ref.req_bank = '0;
      u_ref.req_forced = 1'b1;
      raised = cycle;
      writes_before = wr_done_total;
      acked = -1;
      for (int n = 0; (n < 1000) && (acked < 0); n++) begin
        @(posedge clk);
        #2;
        if (s_req_ack) acked = cycle;
      end
      writes_during = wr_done_total - writes_before;
      // a write picked before the request reaches the eligibility stage
      // still goes, and the mrr then waits wtr from it
      limit = int'(tim.wtr);
      if (int'(tim.ccd) > limit) limit = int'(tim.ccd);
      if (int'(tim.rtrs) > limit) limit = int'(tim.rtrs);
      limit = limit + 2;
      $display("poll writes: %0d writes in 300 cycles, forced mrr to rank %0d taken after %0d cycles",
               writes_before - stream_start, k % NUM_RANKS, acked - raised);
      $display("poll writes: %0d writes issued while it waited", writes_during);
      if (acked < 0) begin
        fail("forced mrr never issued under the write stream");
      end else if (acked - raised > limit) begin
        fail($sformatf("forced mrr waited %0d cycles, limit %0d", acked - raised, limit));
      end
    end
    gen_on = 0;
    wait_drained(3000);
    if (wr_done_total != wr_born_total) fail("writes lost");
    if (mrr_seen < 4) fail("mrr tags missing");
  endtask

  // power-down and self-refresh with quiesce on idle and loaded ranks
  task automatic test_power();
    refi_tb = 700;
    power_down_on = 1;
    self_refresh_on = 1;
    rd_rate = 20;
    wr_rate = 10;
    hp_rate = 5;
    full_rate = 70;
    one_rank = 1;
    for (int k = 0; k < run_cycles / 2000; k++) begin
      gen_on = 1;
      repeat (700) @(posedge clk);
      gen_on = 0;
      repeat (200 + k * 50) @(posedge clk);
      seq_switch();
    end
    wait_drained(5000);
    $display("power: %0d pde, %0d sre, %0d pdx while quiescing, %0d switches, grant max %0d",
             cmd_count[CMD_PDE], cmd_count[CMD_SRE], wake_count, switches, grant_max);
    if (cmd_count[CMD_PDE] == 0) fail("no power-down entry exercised");
    if (cmd_count[CMD_SRE] == 0) fail("no self-refresh entry exercised");
    if (wake_count == 0) fail("no quiesce with a rank in power-down");
    if (rd_done_total != rd_born_total) fail("reads lost");
  endtask

  task automatic test_random(input bit with_switch);
    rd_rate = 45;
    wr_rate = 25;
    hp_rate = 8;
    full_rate = 70;
    one_rank = 0;
    gen_on = 1;
    power_down_on = 1;
    for (int k = 0; k < run_cycles / 1000; k++) begin
      repeat (1000) @(posedge clk);
      if (with_switch) seq_switch();
    end
    gen_on = 0;
    wait_drained(5000);
    $display("random: %0d reads, %0d writes, refab %0d refpb %0d, mrr %0d, pde %0d, switches %0d",
             rd_done_total, wr_done_total, ref_issued, refpb_issued, mrr_seen, pd_entries,
             switches);
    $display("random: hp max latency %0d, be max latency %0d, grant max %0d", hp_max_latency,
             be_max_latency, grant_max);
    if (rd_done_total != rd_born_total) fail("reads lost");
    if (wr_done_total != wr_born_total) fail("writes lost");
    if (with_switch && (seq_mrr_seen != switches)) fail("sequencer mrr tags missing");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sched_random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    verbose = $test$plusargs("verbose");
    trace   = $test$plusargs("trace");
    if (!$value$plusargs("hp_limit=%d", hp_limit)) hp_limit = 100000;
    hp_over = 0;
    errors = 0;
    rd_born_total = 0;
    rd_done_total = 0;
    wr_born_total = 0;
    wr_done_total = 0;
    hp_max_latency = 0;
    be_max_latency = 0;
    grant_max = 0;
    switches = 0;
    seq_mrr_seen = 0;
    mrr_seen = 0;
    ref_issued = 0;
    refpb_issued = 0;
    pd_entries = 0;
    cas_cycles = 0;
    gen_on = 0;
    one_rank = 0;
    one_row = 0;
    power_down_on = 0;
    self_refresh_on = 0;
    sr_entries = 0;
    wake_count = 0;
    traffic_off_prev = 0;
    traffic_off_seen = 0;
    per_bank = 0;
    eager_force = 1;
    if (!$value$plusargs("withdraw=%d", withdraw_rate)) withdraw_rate = 5;
    refi_tb   = 100000;
    rd_rate   = 0;
    wr_rate   = 0;
    hp_rate   = 0;
    full_rate = 100;
    exp_valid = 1'b0;
    reset_models();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;

    unique case (test_name)
      "sched_latency": test_latency();
      "sched_act_after_cas": test_act_after_cas();
      "sched_stream": test_stream();
      "sched_escape": test_escape();
      "sched_escape_blocked": test_escape_blocked();
      "sched_turn_blocked": test_turn_blocked();
      "sched_reset": test_reset();
      "sched_hp_conflict": test_hp_conflict();
      "sched_idle_close": test_idle_close();
      "sched_traffic_off": test_traffic_off();
      "sched_power": test_power();
      "sched_poll_writes": test_poll_writes();
      "sched_random": begin
        refi_tb = 700;
        test_random(1'b0);
      end
      "sched_refpb": begin
        refi_tb  = 200;
        per_bank = 1;
        test_random(1'b0);
      end
      "sched_hp": begin
        refi_tb = 200;
        per_bank = 1;
        hp_limit = 2 + int'(tim.rcd) + int'(tim.rc) + int'(tim.rfc_pb) + 16;
        eager_force = 0;
        test_random(1'b0);
        $display("hp: %0d high-priority reads over %0d cycles", hp_over, hp_limit);
        if (hp_over != 0) fail("high-priority latency bound missed");
      end
      "sched_derate": begin
        derate  = 1'b1;
        refi_tb = 700;
        test_random(1'b0);
      end
      "sched_switch": begin
        refi_tb = 700;
        test_random(1'b1);
      end
      "sched_derate_edges": begin
        refi_tb = 700;
        tim.d_rcd = 7;
        tim.d_ras = 7;
        tim.d_rp = 7;
        tim.d_rc = 7;
        tim.d_rrd = 5;
        fork
          forever begin
            repeat ($urandom_range(20, 200)) @(posedge clk);
            @(negedge clk) derate = !derate;
          end
        join_none
        test_random(1'b0);
      end
      default: fail({"unknown test ", test_name});
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
    end
    $finish;
  end

endmodule
