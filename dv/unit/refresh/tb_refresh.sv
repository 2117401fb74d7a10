module tb_refresh;
  import fly_pkg::*;

  localparam int REFI = 64;
  localparam int REFI_PB = 16;

  logic clk;
  logic rst_n;

  fly_cfg_if cfg_if ();
  fly_ref_if ref_if ();
  fly_mrr_if mrr_if ();
  fly_status_if status_if ();

  fly_refresh #(
      .CH(0)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg_if),
      .refr  (ref_if),
      .mrr   (mrr_if),
      .status(status_if)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int                    errors;

  // scheduler stand-in
  int                    ack_delay;
  int                    wait_count;
  logic                  hold_ack;
  logic     [NUM_RANKS-1:0] hold_rank;
  logic                  gate_unforced;
  int                    gap_credit;
  logic                  broadcast_late;
  logic                  late_valid;
  phy_cmd_t              late_cmd;
  logic     [       2:0] mr4_code_low;
  logic     [       2:0] mr4_code_high;
  // MRR results return six cycles after the acknowledge, in order
  int                    mrr_due        [$];
  int                    mrr_rank_queue [$];
  int                    cycle;

  int                    refab_count    [NUM_RANKS];
  int                    refpb_count    [NUM_RANKS] [NUM_BANKS];
  int                    mrr_count      [NUM_RANKS];
  int                    pde_count      [NUM_RANKS];
  int                    pdx_count      [NUM_RANKS];
  int                    sre_count      [NUM_RANKS];
  int                    srx_count      [NUM_RANKS];
  int                    overdue_count;
  int                    overtemp_count;
  cmd_e                  last_cmd       [NUM_RANKS];

  function automatic phy_cmd_t make_cmd(cmd_e cmd, int rank, int bank);
    phy_cmd_t c;
    c      = '0;
    c.cmd  = cmd;
    c.cs   = NUM_RANKS'(1) << rank;
    c.bank = BANK_W'(bank);
    c.ma   = MA_W'(4);
    return c;
  endfunction

  task automatic count_cmd(phy_cmd_t c);
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (c.cs[r]) begin
        last_cmd[r] = c.cmd;
        case (c.cmd)
          CMD_REFAB: refab_count[r]++;
          CMD_REFPB: refpb_count[r][c.bank]++;
          CMD_MRR:   mrr_count[r]++;
          CMD_PDE:   pde_count[r]++;
          CMD_PDX:   pdx_count[r]++;
          CMD_SRE:   sre_count[r]++;
          CMD_SRX:   srx_count[r]++;
          default:   ;
        endcase
      end
    end
  endtask

  // script commands injected by the test
  logic     script_valid;
  phy_cmd_t script_cmd;

  always_comb begin
    ref_if.req_ack = 1'b0;
    if (ref_if.req_valid && !hold_ack && !hold_rank[ref_if.req_rank] && !script_valid) begin
      if (ref_if.req_forced) begin
        ref_if.req_ack = 1'b1;
      end else if (gate_unforced) begin
        ref_if.req_ack = (gap_credit > 0);
      end else begin
        ref_if.req_ack = (wait_count >= ack_delay);
      end
    end
  end

  always_comb begin
    ref_if.cmd_valid = 1'b0;
    ref_if.cmd       = '0;
    if (script_valid) begin
      ref_if.cmd_valid = 1'b1;
      ref_if.cmd       = script_cmd;
    end else if (broadcast_late) begin
      ref_if.cmd_valid = late_valid;
      ref_if.cmd       = late_cmd;
    end else if (ref_if.req_ack) begin
      ref_if.cmd_valid = 1'b1;
      ref_if.cmd       = make_cmd(ref_if.req_cmd, ref_if.req_rank, ref_if.req_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count    <= 0;
      late_valid    <= 1'b0;
      late_cmd      <= '0;
    end else begin
      wait_count <= (ref_if.req_valid && !ref_if.req_ack) ? wait_count + 1 : 0;
      late_valid <= ref_if.req_ack;
      late_cmd   <= make_cmd(ref_if.req_cmd, ref_if.req_rank, ref_if.req_bank);
    end
  end

  // unforced acknowledges in a gated run, each one spends a gap
  cmd_e                  gap_cmd;
  int                    gap_rank;
  int                    gap_count;
  int                    poll_early_count;

  // command and event counts, cleared by the tests
  always @(posedge clk) begin
    if (rst_n) begin
      if (ref_if.req_ack && !ref_if.req_forced && gate_unforced) begin
        gap_credit--;
        gap_count++;
        gap_cmd  = ref_if.req_cmd;
        gap_rank = int'(ref_if.req_rank);
      end
      if (ref_if.cmd_valid) begin
        count_cmd(ref_if.cmd);
      end
      if (status_if.ev_overdue) begin
        overdue_count++;
      end
      if (status_if.ev_overtemp) begin
        overtemp_count++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      mrr_due.delete();
      mrr_rank_queue.delete();
    end else begin
      if (mrr_now) begin
        void'(mrr_due.pop_front());
        void'(mrr_rank_queue.pop_front());
      end
      if (ref_if.req_ack && (ref_if.req_cmd == CMD_MRR)) begin
        mrr_due.push_back(cycle + 6);
        mrr_rank_queue.push_back(int'(ref_if.req_rank));
      end
      cycle++;
    end
  end

  logic [RANK_W-1:0] mrr_rank_now;
  logic              mrr_now;

  always_comb begin
    mrr_now      = (mrr_due.size() > 0) && (mrr_due[0] == cycle);
    mrr_rank_now = (mrr_due.size() > 0) ? RANK_W'(mrr_rank_queue[0]) : '0;
  end

  always_comb begin
    mrr_if.valid = mrr_now;
    mrr_if.dst   = MRR_TO_REFRESH;
    mrr_if.rank  = mrr_rank_now;
    mrr_if.data  = {5'b0, mr4_code_high, 5'b0, mr4_code_low};
  end

  // traffic stand-in
  logic [NUM_RANKS-1:0]                busy;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] banks_busy;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] banks_hp;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      ref_if.rank_pending[r] = busy[r] || (|banks_busy[r]) || (|banks_hp[r]);
    end
    ref_if.bank_pending = banks_busy | banks_hp;
    ref_if.bank_hp      = banks_hp;
  end

  // Per-bank requests never hit a bank with a queued high-priority read unless forced.
  // A request reflects the queue of the cycle before, so a read that arrives in the
  // acknowledge cycle itself is the scheduler's to hold off.
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] banks_hp_q;

  always @(posedge clk) begin
    banks_hp_q <= banks_hp;
    if (rst_n && ref_if.req_ack && (ref_if.req_cmd == CMD_REFPB) && !ref_if.req_forced
        && banks_hp_q[ref_if.req_rank][ref_if.req_bank]) begin
      $error("unforced REFpb to bank %0d with a high-priority read", ref_if.req_bank);
      errors++;
    end
  end

  // switch readiness as the specification defines it, from the rate of each rank's last
  // MR4 result and its debt one cycle earlier
  logic                  check_switch;
  int                    switch_mismatch;
  int                    quiet_cycles;
  int                    rank_scale     [NUM_RANKS];
  logic                  switch_ok_seen;
  bit                    ready_q;

  function automatic int table_scale(int code);
    logic [31:0] table_word;
    table_word = cfg_if.cfg.mr4_table;
    return int'(table_word[code*4+:2]);
  endfunction

  function automatic int switch_threshold(int rank);
    int interval;
    int window;
    int expiries;
    int limit;
    int threshold;
    interval = cfg_if.cfg.ref_per_bank ? int'(cfg_if.tim.refi_pb) : int'(cfg_if.tim.refi);
    case (rank_scale[rank])
      0: interval = interval / 4;
      1: interval = interval / 2;
      3: interval = interval * 2;
      default: ;
    endcase
    window = ((cfg_if.tim.rfc_ab > cfg_if.tim.xsr) ? int'(cfg_if.tim.rfc_ab) : int'(cfg_if.tim.xsr)) + 128;
    expiries = 9;
    for (int k = 8; k >= 1; k--) begin
      if (k * interval >= window) expiries = k;
    end
    limit = (cfg_if.cfg.postpone_max > 8) ? 8 : int'(cfg_if.cfg.postpone_max);
    threshold = limit - 1 - expiries;
    if (threshold < -int'(cfg_if.cfg.pullin_max)) threshold = -int'(cfg_if.cfg.pullin_max);
    return threshold;
  endfunction

  function automatic bit switch_ready_now();
    bit ready;
    ready = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (((r == 0) || cfg_if.cfg.two_ranks) && !status_if.sr[r]
          && (debt_exact(r) > switch_threshold(r))) begin
        ready = 1'b0;
      end
    end
    return ready;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RANKS; r++) rank_scale[r] = 2;
      quiet_cycles = 0;
      ready_q = 1'b0;
    end else begin
      if (mrr_if.valid) begin
        rank_scale[mrr_if.rank] = table_scale(int'(mr4_code_low));
        quiet_cycles = 0;
      end else begin
        quiet_cycles++;
      end
      if (check_switch && (quiet_cycles > 10) && (status_if.switch_ok !== ready_q)) begin
        switch_mismatch++;
        if (switch_mismatch < 5) begin
          $error("switch_ok %b, expected %b", status_if.switch_ok, ready_q);
        end
      end
      ready_q = switch_ready_now();
    end
  end

  // stimulus changes just after the edge, away from the sampling point
  task automatic cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic clear_counts();
    for (int r = 0; r < NUM_RANKS; r++) begin
      refab_count[r] = 0;
      mrr_count[r]   = 0;
      pde_count[r]   = 0;
      pdx_count[r]   = 0;
      sre_count[r]   = 0;
      srx_count[r]   = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        refpb_count[r][b] = 0;
      end
    end
    overdue_count  = 0;
    overtemp_count = 0;
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end else begin
      $display("ok: %s", what);
    end
  endtask

  task automatic check_range(int value, int low, int high, string what);
    check((value >= low) && (value <= high), $sformatf(
          "%s = %0d, expected %0d..%0d", what, value, low, high));
  endtask

  // register view: signed, saturated at -8 and +7
  function automatic int debt_of(int rank);
    return int'($signed(status_if.debt[rank]));
  endfunction

  // exact debt, for values past the register range
  function automatic int debt_exact(int rank);
    return int'(dut.rank_debt[rank]);
  endfunction

  task automatic reset_dut();
    rst_n                   = 1'b0;
    hold_ack                = 1'b0;
    hold_rank               = '0;
    gate_unforced           = 1'b0;
    gap_credit              = 0;
    status_if.switch_wait   = 1'b0;
    script_valid            = 1'b0;
    script_cmd              = '0;
    busy                    = '0;
    banks_busy              = '0;
    banks_hp                = '0;
    mr4_code_low            = 3'd3;
    mr4_code_high           = 3'd3;
    cfg_if.cfg              = '0;
    cfg_if.cfg.postpone_max = 4'd8;
    cfg_if.cfg.pullin_max   = 4'd2;
    cfg_if.cfg.mr4_table    = 32'hc401_2333;
    cfg_if.tim              = '0;
    cfg_if.tim.refi         = 16'(REFI);
    cfg_if.tim.refi_pb      = 16'(REFI_PB);
    cfg_if.active_sp        = '0;
    cycles(3);
    rst_n = 1'b1;
    cycles(1);
    clear_counts();
  endtask

  task automatic start_traffic();
    cfg_if.cfg.traffic_en = 1'b1;
  endtask

  task automatic inject(cmd_e cmd, int rank, int bank);
    @(negedge clk);
    script_valid = 1'b1;
    script_cmd   = make_cmd(cmd, rank, bank);
    @(negedge clk);
    script_valid = 1'b0;
  endtask

  // all-bank refresh on an idle rank: credit first, then one per interval
  task automatic test_idle_all_bank();
    $display("-- idle all-bank");
    reset_dut();
    start_traffic();
    cycles(REFI * 10 + 2);
    check_range(refab_count[0], 10 + 2 - 1, 10 + 2 + 1, "REFab on an idle rank in 10 intervals");
    check_range(debt_of(0), -2, -1, "credit shows as negative debt");
    check(refab_count[1] == 0, "no refresh for the absent rank");
  endtask

  // busy rank postpones to the limit, then refresh is forced
  task automatic test_postpone();
    $display("-- postpone");
    reset_dut();
    busy[0] = 1'b1;
    cfg_if.cfg.postpone_max = 4'd4;
    start_traffic();
    cycles(REFI * 4 - 4);
    check(refab_count[0] == 0, "no REFab before the postponement limit");
    cycles(REFI * 16);
    check_range(refab_count[0], 16 - 1, 16 + 1, "forced REFab once per interval at the limit");
    check_range(debt_of(0), 3, 4, "debt stays at the limit");
    check(overdue_count == 0, "no overdue while the scheduler serves forced requests");
  endtask

  // a stalled scheduler lets debt pass the limit
  task automatic test_overdue();
    $display("-- overdue");
    reset_dut();
    busy[0] = 1'b1;
    hold_ack = 1'b1;
    cfg_if.cfg.postpone_max = 4'd2;
    start_traffic();
    cycles(REFI * 5 + 4);
    check(overdue_count >= 2, "overdue raised for debt past the limit");
    check_range(debt_of(0), 4, 5, "debt keeps counting");
    hold_ack = 1'b0;
    cycles(REFI);
    check(debt_of(0) <= 2, "forced refreshes pay back to the limit");
  endtask

  // a script refresh counts as payment
  task automatic test_script_refresh();
    $display("-- script refresh");
    reset_dut();
    busy[0] = 1'b1;
    start_traffic();
    cycles(REFI * 3 + 4);
    check(debt_of(0) == 3, "three intervals owed");
    inject(CMD_REFAB, 0, 0);
    inject(CMD_REFAB, 0, 0);
    cycles(2);
    check(debt_of(0) == 1, "two script REFab paid");

    // a script puts the rank into self-refresh under a held forced request
    cfg_if.cfg.postpone_max = 4'd2;
    hold_ack = 1'b1;
    cycles(REFI + 4);
    check(ref_if.req_valid && ref_if.req_forced && ref_if.req_cmd == CMD_REFAB,
          "forced REFab held at the limit");
    inject(CMD_SRE, 0, 0);
    cycles(3);
    check(ref_if.rank_sr[0], "script SRE tracked");
    check(!ref_if.req_valid || ref_if.req_cmd == CMD_SRX, "held REFab withdrawn in self-refresh");
    inject(CMD_SRX, 0, 0);
    hold_ack = 1'b0;
    cycles(2);
    check(!ref_if.rank_sr[0] && debt_exact(0) == 1, "script SRX leaves one refresh owed");
  endtask

  // per-bank mode: owed REFpb go to idle banks, each bank once a round
  task automatic test_per_bank();
    int total;
    int debt_before;
    $display("-- per-bank");
    reset_dut();
    cfg_if.cfg.ref_per_bank = 1'b1;
    banks_busy[0] = 8'b0000_1111;
    banks_hp[0] = 8'b0001_0000;
    start_traffic();
    cycles(REFI_PB * 24 + 4);
    total = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      total += refpb_count[0][b];
    end
    check_range(total + debt_exact(0), 24 - 1, 24 + 1, "REFpb issued and owed per interval");
    check_range(refpb_count[0][5] + refpb_count[0][6] + refpb_count[0][7], 3, 9,
                "idle banks refreshed first");
    check(debt_exact(0) <= 8, "debt within the limit");
    banks_busy[0] = '0;
    banks_hp[0]   = '0;
    debt_before   = debt_exact(0);
    clear_counts();
    cycles(REFI_PB * 16);
    total = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      total += refpb_count[0][b];
    end
    check_range(total, 16 + debt_before + 2 - 1, 16 + debt_before + 2 + 1,
                "idle rank pays its debt, takes credit and keeps the rate");
    for (int b = 0; b < NUM_BANKS; b++) begin
      check_range(refpb_count[0][b], total / NUM_BANKS - 1, total / NUM_BANKS + 1, $sformatf(
                  "bank %0d refreshed once a round", b));
    end
    check(refab_count[0] == 0, "no REFab in per-bank mode");
  endtask

  // mr4 polling, scaling, derating and overtemperature
  task automatic test_mr4();
    $display("-- mr4");
    reset_dut();
    busy[0] = 1'b1;
    cfg_if.cfg.postpone_max = 4'd0;
    cfg_if.cfg.mr4_interval = 16'd8;
    mr4_code_low = 3'd5;
    mr4_code_high = 3'd0;
    start_traffic();
    cycles(128 + 40);
    check(mrr_count[0] >= 1, "MR4 polled");
    check(!status_if.derate, "code 5 does not derate");
    clear_counts();
    cycles(REFI * 8);
    check_range(refab_count[0], 32 - 2, 32 + 2, "x0.25 rate gives four REFab per base interval");
    cfg_if.cfg.byte_mode = 1'b1;
    mr4_code_low = 3'd3;
    mr4_code_high = 3'd6;
    cycles(128 + 40);
    check(status_if.derate && ref_if.derate, "worse die in byte mode derates");
    mr4_code_low  = 3'd7;
    mr4_code_high = 3'd1;
    clear_counts();
    cycles(128 + 40);
    check(overtemp_count >= 1, "overtemperature code raises the event");
    mr4_code_low  = 3'd1;
    mr4_code_high = 3'd1;
    cycles(128 + 40);
    check(!status_if.derate, "cool code clears derating");
    clear_counts();
    cycles(REFI * 8);
    check_range(refab_count[0], 4 - 1, 4 + 1, "x2 rate gives one REFab per two base intervals");
  endtask

  // power-down on idle, woken by traffic
  task automatic test_power_down();
    int debt_start;
    $display("-- power-down");
    reset_dut();
    cfg_if.cfg.pd_idle = 10'd20;
    start_traffic();
    cycles(REFI / 2);
    check(ref_if.rank_pd[0] && status_if.pd[0], "idle rank in power-down");
    busy[0] = 1'b1;
    cycles(4);
    check(!ref_if.rank_pd[0], "pending request wakes the rank");
    check(pdx_count[0] == 1, "one PDX");
    busy[0] = 1'b0;
    cycles(40);
    check(ref_if.rank_pd[0], "back in power-down");
    clear_counts();
    debt_start = debt_exact(0);
    cycles(REFI * 12);
    check_range(refab_count[0] + debt_exact(0) - debt_start, 12 - 1, 12 + 1,
                "refresh postponed in power-down and paid when forced");
    check(refab_count[0] >= 2, "forced refresh wakes the rank");
    check(overdue_count == 0, "no overdue from power-down");
    check(ref_if.rank_pd[0] && debt_of(0) >= 6, "rank returns to power-down near the limit");
  endtask

  // self-refresh: debt paid first, timer stopped, one refresh owed after exit
  task automatic test_self_refresh();
    $display("-- self-refresh");
    reset_dut();
    busy[0] = 1'b1;
    cfg_if.cfg.pullin_max = 4'd0;
    cfg_if.cfg.mr4_interval = 16'd100;
    start_traffic();
    cycles(REFI * 3 + 4);
    check(debt_of(0) == 3, "debt built while busy");
    clear_counts();
    cfg_if.cfg.sr_req[0] = 1'b1;
    busy[0] = 1'b0;
    cycles(REFI);
    check(ref_if.rank_sr[0] && status_if.sr[0], "rank in self-refresh");
    check(refab_count[0] >= 3, "debt paid before SRE");
    check(last_cmd[0] == CMD_SRE, "SRE after the refreshes");
    clear_counts();
    cycles(REFI * 4);
    check(refab_count[0] == 0 && mrr_count[0] == 0, "nothing issued in self-refresh");
    busy[0] = 1'b1;
    cycles(20);
    check(ref_if.rank_sr[0] && srx_count[0] == 0,
          "software request holds self-refresh over traffic");
    cfg_if.cfg.sr_req[0] = 1'b0;
    cycles(3);
    check(srx_count[0] == 1, "SRX when the request drops");
    check(debt_of(0) == 1, "one refresh owed after exit");
    cycles(12);
    check(mrr_count[0] == 1, "MR4 polled first after exit");
    cfg_if.cfg.ref_per_bank = 1'b1;
    busy[0] = 1'b0;
    cfg_if.cfg.sr_req[0] = 1'b1;
    cycles(REFI * 2);
    check(ref_if.rank_sr[0], "back in self-refresh");
    busy[0] = 1'b1;
    cfg_if.cfg.sr_req[0] = 1'b0;
    cycles(3);
    check(debt_exact(0) == 8 && debt_of(0) == 7, "a full round owed after exit in per-bank mode");
    busy[0] = 1'b0;
    cfg_if.cfg.sr_idle = 16'd4;
    cycles(REFI * 3);
    check(ref_if.rank_sr[0], "idle rank enters self-refresh on its own");
    clear_counts();
    busy[0] = 1'b1;
    cycles(4);
    check(!ref_if.rank_sr[0] && srx_count[0] == 1, "traffic ends an idle self-refresh");
  endtask

  // both broadcast timings and two ranks
  task automatic test_two_ranks();
    $display("-- two ranks");
    reset_dut();
    broadcast_late = 1'b1;
    cfg_if.cfg.two_ranks = 1'b1;
    busy = 2'b11;
    cfg_if.cfg.postpone_max = 4'd1;
    ack_delay = 3;
    start_traffic();
    cycles(REFI * 10 + 4);
    check_range(refab_count[0], 9, 11, "rank 0 forced REFab");
    check_range(refab_count[1], 9, 11, "rank 1 forced REFab");
    broadcast_late = 1'b0;
    ack_delay = 0;
  endtask

  // random traffic, acknowledge delays and stalls: every expiry is paid or still owed
  task automatic test_random();
    int interval;
    int periods;
    int paid[NUM_RANKS];
    int debt_start[NUM_RANKS];
    bit per_bank;
    $display("-- random");
    reset_dut();
    per_bank                = 1'($urandom);
    broadcast_late          = 1'($urandom);
    interval                = per_bank ? REFI_PB * 2 : REFI;
    cfg_if.cfg.two_ranks    = 1'b1;
    cfg_if.cfg.ref_per_bank = per_bank;
    cfg_if.tim.refi_pb      = 16'(interval);
    cfg_if.cfg.pullin_max   = 4'($urandom_range(0, 3));
    start_traffic();
    cycles(interval * 2);
    clear_counts();
    for (int r = 0; r < NUM_RANKS; r++) begin
      debt_start[r] = debt_exact(r);
    end
    periods = 60;
    for (int k = 0; k < periods * 2; k++) begin
      busy = 2'($urandom);
      banks_busy = per_bank ? {NUM_RANKS * NUM_BANKS{1'b0}} | 16'($urandom) : '0;
      banks_hp = per_bank && ($urandom_range(0, 3) == 0) ? 16'(1 << $urandom_range(0, 15)) : '0;
      ack_delay = $urandom_range(0, 12);
      cfg_if.cfg.pd_idle = ($urandom_range(0, 2) == 0) ? 10'($urandom_range(4, 24)) : '0;
      hold_ack = ($urandom_range(0, 5) == 0);
      cycles(interval / 2);
    end
    hold_ack = 1'b0;
    busy     = '1;
    cycles(4);
    for (int r = 0; r < NUM_RANKS; r++) begin
      paid[r] = refab_count[r] * (per_bank ? NUM_BANKS : 1);
      for (int b = 0; b < NUM_BANKS; b++) begin
        paid[r] += refpb_count[r][b];
      end
      check_range(paid[r] + debt_exact(r) - debt_start[r], periods - 1, periods + 1, $sformatf(
                  "rank %0d refresh paid and owed over %0d intervals", r, periods));
    end
    check(overdue_count == 0, "no overdue with stalls shorter than an interval");
    broadcast_late = 1'b0;
    ack_delay      = 0;
  endtask

  // a switch waits for every rank to be below its threshold, and the wait pays debt
  task automatic test_switch_wait(bit per_bank);
    int interval;
    int threshold;
    int waited;
    int bound;
    int needed;
    int refab_before;
    int refpb_total;
    bit dropped;
    $display("-- switch wait, %s", per_bank ? "per-bank" : "all-bank");
    reset_dut();
    interval                = per_bank ? 32 : REFI;
    cfg_if.cfg.two_ranks    = 1'b1;
    cfg_if.cfg.ref_per_bank = per_bank;
    cfg_if.tim.refi_pb      = 16'(interval);
    cfg_if.tim.rfc_ab       = 10'd20;
    cfg_if.tim.xsr          = 10'd24;
    busy                    = 2'b11;
    gate_unforced           = 1'b1;
    switch_mismatch         = 0;
    check_switch            = 1'b1;
    start_traffic();

    // the window of 152 cycles holds three intervals of 64 (all-bank) or five of 32
    threshold = switch_threshold(0);
    check(threshold == (per_bank ? 2 : 4), $sformatf("threshold %0d from the window", threshold));
    cycles(interval * 2 - 4);
    check(status_if.switch_ok, "ready while the debt is low");
    cycles(interval * 11);
    check(debt_exact(0) >= 7 && debt_exact(1) >= 7, "debt held near the limit under load");
    check(!status_if.switch_ok, "not ready near the limit");
    cycles(interval * 4);
    check(!status_if.switch_ok, "the forced refresh at the limit does not make it ready");

    // the wait pays down with forced refreshes and stays ready
    needed = 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      needed += per_bank ? 1 : debt_exact(r) - threshold + 1;
    end
    // L is 32 with these timing values, and the stand-in scheduler takes forced
    // requests at once
    bound = needed * 32 + 8;
    refab_before = refab_count[0] + refab_count[1];
    status_if.switch_wait = 1'b1;
    waited = 0;
    while (!status_if.switch_ok && waited < 2000) begin
      cycles(1);
      waited++;
    end
    $display("switch_ok after %0d cycles of wait, bound %0d", waited, bound);
    check(waited <= bound, $sformatf("ready within %0d cycles", bound));
    if (per_bank) begin
      check(refab_count[0] + refab_count[1] - refab_before == 2, "one REFab per rank pays the debt");
    end
    dropped = 1'b0;
    for (int k = 0; k < interval * 12; k++) begin
      cycles(1);
      if (!status_if.switch_ok) dropped = 1'b1;
    end
    check(!dropped, "stays ready while the wait lasts");
    check(debt_exact(0) <= threshold && debt_exact(1) <= threshold, "debt kept at the threshold");

    // after the wait the debt climbs again
    status_if.switch_wait = 1'b0;
    cycles(interval * 10);
    check(!status_if.switch_ok, "not ready once the debt is back near the limit");

    // a hotter rate lowers the threshold, polled under load
    refpb_total = 0;
    cfg_if.cfg.mr4_interval = 16'd4;
    mr4_code_low = 3'd4;
    cycles(64 * 3);
    check(switch_threshold(0) == (per_bank ? -2 : 2), "half rate lowers the threshold");
    status_if.switch_wait = 1'b1;
    waited = 0;
    while (!status_if.switch_ok && waited < 2000) begin
      cycles(1);
      waited++;
    end
    $display("switch_ok after %0d cycles of wait at half rate", waited);
    check(waited < 2000, "ready at half rate");
    for (int b = 0; b < NUM_BANKS; b++) begin
      refpb_total += refpb_count[0][b] + refpb_count[1][b];
    end
    if (per_bank) begin
      check(refpb_total > 0, "REFpb pulls in below zero");
    end
    status_if.switch_wait = 1'b0;

    // a forced refresh raised by the wait is dropped when the wait ends without it
    cycles(interval * 2);
    hold_ack = 1'b1;
    status_if.switch_wait = 1'b1;
    cycles(6);
    check(ref_if.req_valid && ref_if.req_forced && (ref_if.req_cmd inside {CMD_REFAB, CMD_REFPB}),
          "the wait raises a forced refresh");
    status_if.switch_wait = 1'b0;
    cycles(4);
    check(!(ref_if.req_valid && ref_if.req_forced && (ref_if.req_cmd inside {CMD_REFAB, CMD_REFPB})),
          "the forced refresh is dropped when the wait ends below the limit");
    hold_ack = 1'b0;
    check_switch = 1'b0;
    check(switch_mismatch == 0, "switch_ok matches the threshold rule in every cycle");
    check(overdue_count == 0, "no overdue");
  endtask

  // an unforced poll waits behind an owed refresh of its own rank and of the other rank
  task automatic test_poll_yield(bit per_bank);
    int early;
    $display("-- poll yields, %s", per_bank ? "per-bank" : "all-bank");
    reset_dut();
    cfg_if.cfg.two_ranks    = 1'b1;
    cfg_if.cfg.ref_per_bank = per_bank;
    cfg_if.tim.refi_pb      = 16'd32;
    cfg_if.cfg.mr4_interval = 16'd8;
    cfg_if.cfg.pullin_max   = 4'd0;
    // in per-bank mode every bank is free, so both ranks can refresh unforced at any time;
    // in all-bank mode only the idle rank 1 can
    busy                    = per_bank ? 2'b11 : 2'b01;
    gate_unforced           = 1'b1;
    gap_count               = 0;
    early                   = 0;
    start_traffic();
    for (int k = 0; k < 40; k++) begin
      int waited;
      cycles($urandom_range(20, 60));
      gap_credit = 1;
      waited = 0;
      while ((gap_credit > 0) && (waited < 100)) begin
        cycles(1);
        waited++;
      end
      gap_credit = 0;
      if ((waited < 100) && (gap_cmd == CMD_MRR)) begin
        for (int r = per_bank ? 0 : 1; r < NUM_RANKS; r++) begin
          if (debt_exact(r) > 1) early++;
        end
      end
    end
    check(gap_count > 20, $sformatf("%0d of 40 gaps used", gap_count));
    check(mrr_count[0] + mrr_count[1] > 0, "polls still issue");
    check(early == 0, "no unforced poll while a rank owes a refresh that could go");
    check(overdue_count == 0, "no overdue");
  endtask

  // a set-point change ends the running interval: one unit at once, then a full interval
  task automatic test_sp_change();
    int debt_before;
    $display("-- set-point change");
    reset_dut();
    busy[0] = 1'b1;
    start_traffic();
    cycles(REFI + REFI / 2);
    debt_before = debt_exact(0);
    cfg_if.active_sp = 2'd1;
    cycles(2);
    check(debt_exact(0) == debt_before + 1, "one unit at the change");
    cycles(REFI - 4);
    check(debt_exact(0) == debt_before + 1, "no expiry within the new interval");
    cycles(6);
    check(debt_exact(0) == debt_before + 2, "expiry a full interval after the change");
    check(overdue_count == 0, "no overdue");
  endtask

  // a set-point change to a longer interval: the next expiry is a full new interval after the change
  task automatic sp_swap(int sp, int interval, output int first, output int second);
    int debt_last;
    int start;
    @(posedge clk);
    #1;
    cfg_if.active_sp = 2'(sp);
    if (cfg_if.cfg.ref_per_bank) cfg_if.tim.refi_pb = 16'(interval);
    else cfg_if.tim.refi = 16'(interval);
    start     = cycle;
    debt_last = debt_exact(0);
    first     = -1;
    second    = -1;
    while ((second < 0) && (cycle - start < 4 * REFI)) begin
      cycles(1);
      if (debt_exact(0) > debt_last) begin
        if (first < 0) first = cycle - start;
        else second = cycle - start;
      end
      debt_last = debt_exact(0);
    end
  endtask

  task automatic test_sp_interval(bit per_bank);
    int first;
    int second;
    int slow;
    $display("-- set-point change to a longer interval, %s", per_bank ? "per-bank" : "all-bank");
    reset_dut();
    cfg_if.cfg.ref_per_bank = per_bank;
    slow = per_bank ? REFI_PB * 2 : REFI;
    if (per_bank) cfg_if.tim.refi_pb = 16'(slow);
    start_traffic();

    // full credit first, so that the expiries below are never paid
    for (int n = 0; (n < 20 * REFI) && (debt_exact(0) > -2); n++) cycles(1);
    check(debt_exact(0) == -2, "full credit before the changes");
    busy[0]       = 1'b1;
    banks_busy[0] = '1;
    cycles(slow / 2);
    sp_swap(2, slow / 4, first, second);
    check(first == 1, $sformatf("expiry at the change to set point 2 (cycle %0d)", first));
    check(second == 1 + slow / 4, $sformatf("next expiry at cycle %0d, expected %0d", second, 1 + slow / 4));
    cycles(slow / 8);
    sp_swap(0, slow, first, second);
    check(first == 1, $sformatf("expiry at the change to set point 0 (cycle %0d)", first));
    check(second == 1 + slow, $sformatf("next expiry at cycle %0d, expected %0d", second, 1 + slow));
    cycles(3);
    sp_swap(1, slow / 2, first, second);
    check(first == 1, $sformatf("expiry at the change to set point 1 (cycle %0d)", first));
    check(second == 1 + slow / 2, $sformatf("next expiry at cycle %0d, expected %0d", second, 1 + slow / 2));
    sp_swap(0, slow, first, second);
    check(second == 1 + slow, $sformatf("next expiry at cycle %0d, expected %0d", second, 1 + slow));
    busy          = '0;
    banks_busy    = '0;
  endtask

  // traffic enable with a postpone limit of 0 or 1, the lowest the register takes
  task automatic test_switch_ok_start();
    for (int limit = 0; limit <= 1; limit++) begin
      $display("-- switch readiness at the start of refresh, postpone limit %0d", limit);
      reset_dut();
      cfg_if.cfg.postpone_max = 4'(limit);
      cfg_if.cfg.pullin_max   = 4'd2;
      cycles(12);
      check(status_if.switch_ok === 1'b1, "switch_ok before refresh starts");
      start_traffic();
      cycles(REFI * 3);
      check(overdue_count == 0, "no overdue");
    end
  endtask

  // no rank-1 command from the refresh unit once TWO_RANKS is cleared
  task automatic test_rank_off(bit forced);
    int waited;
    $display("-- second rank turned off, %s request", forced ? "forced" : "unforced");
    reset_dut();
    cfg_if.cfg.two_ranks    = 1'b1;
    cfg_if.cfg.ref_per_bank = 1'b1;
    if (forced) begin
      cfg_if.cfg.postpone_max = 4'd1;
      busy[1]                 = 1'b1;
      banks_busy[1]           = '1;
      hold_rank[1]            = 1'b1;
    end
    start_traffic();
    waited = 0;
    while (!(ref_if.req_valid && (ref_if.req_rank == 1) && (ref_if.req_forced == forced))
           && (waited < 8 * REFI)) begin
      cycles(1);
      waited++;
    end
    check(waited < 8 * REFI, "rank-1 request seen");
    if (forced) cycles(2);
    cfg_if.cfg.two_ranks = 1'b0;
    clear_counts();
    cycles(2);
    hold_rank = '0;
    cycles(REFI * 3);
    check(refab_count[1] == 0 && mrr_count[1] == 0 && pde_count[1] == 0 && sre_count[1] == 0,
          "no rank-1 command after the change");
    for (int b = 0; b < NUM_BANKS; b++) begin
      check(refpb_count[1][b] == 0, $sformatf("no rank-1 REFpb to bank %0d after the change", b));
    end
    check(refpb_count[0][0] > 0, "rank 0 still refreshed");
    busy       = '0;
    banks_busy = '0;
  endtask

  // cycles from rank 0 reaching its postpone limit to its next REFab
  task automatic limit_to_refab(int limit, output int delay);
    int count;
    int waited;
    waited = 0;
    while ((debt_exact(0) >= limit) && (waited < 4 * REFI)) begin
      cycles(1);
      waited++;
    end
    while ((debt_exact(0) < limit) && (waited < 4 * REFI)) begin
      cycles(1);
      waited++;
    end
    count = refab_count[0];
    delay = 0;
    while ((refab_count[0] == count) && (delay < 2 * REFI)) begin
      cycles(1);
      delay++;
    end
  endtask

  // an all-bank refresh at the limit waits for a high-priority request in the first half
  // of its interval and goes before the next expiry
  task automatic test_hp_defer();
    int delay;
    int count;
    $display("-- all-bank refresh at the limit beside a high-priority request");
    reset_dut();
    busy[0] = 1'b1;
    cfg_if.cfg.postpone_max = 4'd2;
    start_traffic();
    limit_to_refab(2, delay);
    check_range(delay, 0, 4, "REFab at the limit goes at once without a high-priority request");
    banks_hp[0][3] = 1'b1;
    for (int k = 0; k < 4; k++) begin
      limit_to_refab(2, delay);
      check_range(delay, REFI / 2 - 2, REFI / 2 + 4, "REFab at the limit waits half an interval");
    end

    // the request leaves while the refresh waits
    while (debt_exact(0) >= 2) cycles(1);
    while (debt_exact(0) < 2) cycles(1);
    cycles(REFI / 4);
    banks_hp = '0;
    count    = refab_count[0];
    delay    = 0;
    while ((refab_count[0] == count) && (delay < REFI)) begin
      cycles(1);
      delay++;
    end
    check_range(delay, 0, 4, "REFab goes at once when the request has left");
    check(overdue_count == 0, "debt never passes the limit at an expiry");
  endtask

  // cycles until the next REFab of rank 0
  task automatic next_refab(output int delay);
    int count;
    count = refab_count[0];
    delay = 0;
    while ((refab_count[0] == count) && (delay < 4 * REFI)) begin
      cycles(1);
      delay++;
    end
  endtask

  // debt above a lowered limit is paid one REFab at a time, each after the window that
  // follows the last REFab while a high-priority request waits
  task automatic test_hp_excess();
    int window;
    int delay;
    int most;
    $display("-- debt above a lowered limit beside a high-priority request");
    reset_dut();
    busy[0] = 1'b1;
    cfg_if.tim.rfc_ab = 10'd8;
    cfg_if.tim.rc = 8'd4;
    window = 8 + 4 + 16;
    start_traffic();
    cycles(REFI * 6 + 4);
    check(debt_exact(0) == 6, "six intervals owed");
    banks_hp[0][2] = 1'b1;
    cfg_if.cfg.postpone_max = 4'd2;
    next_refab(delay);
    check_range(delay, 0, 4, "first REFab past the limit goes at once");
    for (int k = 0; k < 3; k++) begin
      next_refab(delay);
      check_range(delay, window, window + 4, "next REFab waits out the window");
    end

    // the request leaves inside the window
    cycles(4);
    banks_hp = '0;
    next_refab(delay);
    check_range(delay, 0, 4, "REFab goes at once when the request has left");
    cycles(1);
    banks_hp[0][5] = 1'b1;
    next_refab(delay);
    check_range(delay, window - 2, window + 4, "a new request holds the next REFab");
    while (debt_exact(0) > 2) cycles(1);
    banks_hp = '0;

    // a window longer than the interval stops at the device's own limit
    reset_dut();
    busy[0] = 1'b1;
    cfg_if.tim.rfc_ab = 10'd200;
    start_traffic();
    cycles(REFI * 6 + 4);
    banks_hp[0][2] = 1'b1;
    cfg_if.cfg.postpone_max = 4'd2;
    most = 0;
    for (int n = 0; n < REFI * 12; n++) begin
      cycles(1);
      if (debt_exact(0) > most) most = debt_exact(0);
    end
    check(most == 8, $sformatf("debt held at the device limit of 8 (reached %0d)", most));
    banks_hp = '0;
  endtask

  // every bank of rank 0 but bank 3 refreshed since the counts were cleared
  function automatic bit round_left_bank3();
    bit left;
    left = (refpb_count[0][3] == 0);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ((b != 3) && (refpb_count[0][b] == 0)) left = 1'b0;
    end
    return left;
  endfunction

  // a new round run until bank 3 is the last bank of rank 0 left, at a debt of 4 or more
  task automatic wait_round_bank3(int limit);
    int waited;
    clear_counts();
    waited = 0;
    while (!(round_left_bank3() && (debt_exact(0) >= 4)) && (waited < limit)) begin
      cycles(1);
      waited++;
    end
    check(round_left_bank3(), "bank 3 left alone in the round");
  endtask

  // cycles until rank 0 refreshes bank 3, with the highest debt seen on the way
  task automatic wait_bank3(int limit, output int waited, output int most, output int at_device);
    int count;
    count     = refpb_count[0][3];
    waited    = 0;
    most      = debt_exact(0);
    at_device = -1;
    while ((refpb_count[0][3] == count) && (waited < limit)) begin
      cycles(1);
      waited++;
      if (debt_exact(0) > most) most = debt_exact(0);
      if ((at_device < 0) && (debt_exact(0) == 8)) at_device = waited;
    end
  endtask

  // a forced REFpb keeps away from a row opened for a high-priority read while the debt is
  // below 8, or 8 with room to issue before the next expiry, and takes the bank before the
  // read's ACT
  task automatic test_hp_row_pb();
    int waited;
    int most;
    int at_device;
    int interval;
    int room;
    $display("-- forced per-bank refresh beside a row opened for a high-priority read");
    reset_dut();
    cfg_if.cfg.ref_per_bank = 1'b1;
    cfg_if.cfg.postpone_max = 4'd2;
    interval = 64;
    room = interval - 32 - 1;
    cfg_if.tim.refi_pb = 16'(interval);
    banks_busy[0] = '1;
    banks_hp[0][3] = 1'b1;
    start_traffic();
    wait_bank3(interval * 16, waited, most, at_device);
    check(refpb_count[0][3] == 1, "bank of a read that has not opened its row refreshed last in the round");
    check(most <= 2, "no wait before the read's ACT");

    inject(CMD_ACT, 0, 3);
    clear_counts();
    wait_bank3(interval * 24, waited, most, at_device);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (b != 3) check(refpb_count[0][b] == 1, $sformatf("bank %0d refreshed in the round", b));
    end
    check(most == 8, $sformatf("opened row kept until the debt reaches 8 (reached %0d)", most));
    check_range(waited - at_device, room - 2, room + 4, "at 8 the wait ends when the REFpb has just room before the expiry");

    // the read leaves while the refresh waits
    wait_round_bank3(interval * 24);
    banks_hp[0][3] = 1'b0;
    wait_bank3(interval * 4, waited, most, at_device);
    check_range(waited, 0, 4, "REFpb goes at once when the read has left");

    // a precharge ends the hold
    banks_hp[0][3] = 1'b1;
    inject(CMD_ACT, 0, 3);
    wait_round_bank3(interval * 24);
    inject(CMD_PRE, 0, 3);
    wait_bank3(interval * 4, waited, most, at_device);
    check_range(waited, 0, 4, "REFpb goes at once when the row is closed");

    // a held REFpb whose bank the read opens first is dropped
    clear_counts();
    waited = 0;
    while (!round_left_bank3() && (waited < interval * 24)) begin
      cycles(1);
      waited++;
    end
    hold_ack = 1'b1;
    waited   = 0;
    while (!(ref_if.req_valid && ref_if.req_forced && (ref_if.req_cmd == CMD_REFPB) && (ref_if.req_bank == 3))
           && (waited < interval * 4)) begin
      cycles(1);
      waited++;
    end
    check(ref_if.req_valid && (ref_if.req_bank == 3), "forced REFpb of the read's bank held before its ACT");
    inject(CMD_ACT, 0, 3);
    cycles(3);
    check(!(ref_if.req_valid && (ref_if.req_cmd == CMD_REFPB) && (ref_if.req_bank == 3)),
          "held REFpb dropped after the read's ACT");
    hold_ack = 1'b0;
    banks_hp = '0;

    // at the reset limit a rank with a high-priority request and no free bank is forced k
    // intervals before 8, the least k whose intervals and the room at 8 reach the row window
    // of 320 cycles here, and without the request at the limit
    check_forcing_point(192, 1'b1, 7);
    check_forcing_point(64, 1'b1, 3);
    check_forcing_point(64, 1'b0, 8);
  endtask

  task automatic check_forcing_point(int interval, bit with_hp, int expected);
    int most;
    reset_dut();
    cfg_if.cfg.ref_per_bank = 1'b1;
    cfg_if.tim.refi_pb = 16'(interval);
    banks_busy[0] = '1;
    banks_hp[0][5] = with_hp;
    start_traffic();
    most = 0;
    for (int n = 0; n < interval * 24; n++) begin
      cycles(1);
      if (debt_exact(0) > most) most = debt_exact(0);
    end
    check(most == expected, $sformatf("busy rank with an interval of %0d and %s refreshed from a debt of %0d (reached %0d)",
                                      interval, with_hp ? "a high-priority request" : "none", expected, most));
    check(overdue_count == 0, "no overdue at the reset limit");
  endtask

  // two ranks, set point 0 timing, each with a held row on bank 7
  // The stand-in issues a REFpb no earlier than tRC after its bank's last ACT, tRP after the
  // request and pbr2pbr after the rank's last REFpb, and the read opens a new row of its bank in
  // the cycle that bank's REFpb is first requested, before a scheduler would block it.
  task automatic run_hp_row_ranks(bit with_rows, int interval, bit two_ranks, output int most[NUM_RANKS]);
    int now;
    int start;
    int ready_at;
    int last_act[NUM_RANKS][NUM_BANKS];
    int last_refpb[NUM_RANKS];
    int reopen_at[NUM_RANKS];
    int seen_pb[NUM_RANKS];
    int seen_last[NUM_RANKS];
    int key;
    int pending_act[$];
    reset_dut();
    cfg_if.cfg.ref_per_bank = 1'b1;
    cfg_if.cfg.two_ranks    = two_ranks;
    cfg_if.cfg.postpone_max = 4'd4;
    cfg_if.tim.rcd          = 8'd10;
    cfg_if.tim.rp_pb        = 8'd10;
    cfg_if.tim.ras          = 8'd23;
    cfg_if.tim.rc           = 8'd33;
    cfg_if.tim.wtp          = 8'd16;
    cfg_if.tim.pbr2pbr      = 8'd48;
    cfg_if.tim.rfc_pb       = 10'd75;
    cfg_if.tim.d_rcd        = 4'd1;
    cfg_if.tim.d_ras        = 4'd1;
    cfg_if.tim.d_rp         = 4'd1;
    cfg_if.tim.d_rc         = 4'd1;
    cfg_if.tim.refi_pb      = 16'(interval);
    banks_busy = '1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      banks_hp[r][7] = with_rows;
      last_refpb[r]  = -1000;
      reopen_at[r]   = with_rows ? 4 : -1;
      seen_pb[r]     = 0;
      seen_last[r]   = 0;
      most[r]        = 0;
      for (int b = 0; b < NUM_BANKS; b++) last_act[r][b] = -1000;
    end
    start_traffic();
    key = -1;
    start = 0;
    for (now = 0; now < interval * 80; now++) begin
      cycles(1);
      script_valid = 1'b0;

      // issued REFpbs
      for (int r = 0; r < NUM_RANKS; r++) begin
        int total;
        total = 0;
        for (int b = 0; b < NUM_BANKS; b++) total += refpb_count[r][b];
        if (total != seen_pb[r]) begin
          seen_pb[r]    = total;
          last_refpb[r] = now;
        end
        if (refpb_count[r][7] != seen_last[r]) begin
          seen_last[r] = refpb_count[r][7];
          if (with_rows) reopen_at[r] = now + 20;
        end
        if (debt_exact(r) > most[r]) begin
          most[r] = debt_exact(r);
          if (most[r] > 8) $display("cycle %0d: rank %0d debt %0d", now, r, most[r]);
        end
      end

      // the read's row
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (now == reopen_at[r]) pending_act.push_back(r);
      end
      if (ref_if.req_valid && ref_if.req_forced && (ref_if.req_cmd == CMD_REFPB)) begin
        if (key != int'(ref_if.req_rank) * NUM_BANKS + int'(ref_if.req_bank)) begin
          key   = int'(ref_if.req_rank) * NUM_BANKS + int'(ref_if.req_bank);
          start = now;
          if (with_rows && (ref_if.req_bank == 7) && (debt_exact(int'(ref_if.req_rank)) >= 8)) begin
            $display("cycle %0d: forced REFpb of rank %0d bank 7 requested at debt %0d, timer %0d", now,
                     ref_if.req_rank, debt_exact(int'(ref_if.req_rank)), int'(dut.g_rank[0].u_rank.timer_q));
          end
          if (with_rows && (ref_if.req_bank == 7)) pending_act.push_back(int'(ref_if.req_rank));
        end
      end else begin
        key = -1;
      end
      if (pending_act.size() > 0) begin
        int r;
        r = pending_act.pop_front();
        script_valid = 1'b1;
        script_cmd   = make_cmd(CMD_ACT, r, 7);
        last_act[r][7] = now;
      end

      // scheduler stand-in
      hold_ack = 1'b0;
      if (key >= 0) begin
        int r;
        int b;
        r = key / NUM_BANKS;
        b = key % NUM_BANKS;
        ready_at = start + 4 + 11;
        if (last_act[r][b] + 35 > ready_at) ready_at = last_act[r][b] + 35;
        if (last_refpb[r] + 48 > ready_at) ready_at = last_refpb[r] + 48;
        hold_ack = (now < ready_at);
      end
    end
    script_valid = 1'b0;
    hold_ack     = 1'b0;
    banks_busy   = '0;
    banks_hp     = '0;
  endtask

  task automatic test_hp_row_ranks();
    int most[NUM_RANKS];
    $display("-- held rows on two ranks at an interval shorter than P");
    run_hp_row_ranks(1'b0, 65, 1'b1, most);
    check(most[0] <= 5 && most[1] <= 5, $sformatf(
          "without held rows the debt stays near the postpone limit of 4 (reached %0d, %0d)", most[0], most[1]));
    run_hp_row_ranks(1'b1, 65, 1'b0, most);
    check(most[0] <= 8, $sformatf("one rank with a held row keeps the limit of 8 (reached %0d)", most[0]));
    run_hp_row_ranks(1'b1, 260, 1'b1, most);
    check(most[0] <= 8 && most[1] <= 8, $sformatf(
          "two ranks with held rows at x1 keep the limit of 8 (reached %0d, %0d)", most[0], most[1]));
    run_hp_row_ranks(1'b1, 65, 1'b1, most);
    check(most[0] <= 8 && most[1] <= 8, $sformatf(
          "two ranks with held rows at x0.25 keep the limit of 8 (reached %0d, %0d)", most[0], most[1]));
  endtask

  initial begin
    string test;
    errors = 0;
    check_switch = 1'b0;
    ack_delay = 0;
    broadcast_late = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "refresh_all";
    end
    case (test)
      "refresh_idle": test_idle_all_bank();
      "refresh_postpone": test_postpone();
      "refresh_overdue": test_overdue();
      "refresh_script": test_script_refresh();
      "refresh_per_bank": test_per_bank();
      "refresh_mr4": test_mr4();
      "refresh_power_down": test_power_down();
      "refresh_self_refresh": test_self_refresh();
      "refresh_two_ranks": test_two_ranks();
      "refresh_random": test_random();
      "refresh_switch_wait": test_switch_wait(1'b0);
      "refresh_sp_change": test_sp_change();
      "refresh_sp_interval": test_sp_interval(1'b0);
      "refresh_sp_interval_pb": test_sp_interval(1'b1);
      "refresh_switch_ok_start": test_switch_ok_start();
      "refresh_rank_off": test_rank_off(1'b0);
      "refresh_rank_off_forced": test_rank_off(1'b1);
      "refresh_switch_wait_pb": test_switch_wait(1'b1);
      "refresh_poll_yield": test_poll_yield(1'b0);
      "refresh_poll_yield_pb": test_poll_yield(1'b1);
      "refresh_hp_defer": test_hp_defer();
      "refresh_hp_excess": test_hp_excess();
      "refresh_hp_row_pb": test_hp_row_pb();
      "refresh_hp_row_ranks": test_hp_row_ranks();
      "refresh_all": begin
        test_idle_all_bank();
        test_postpone();
        test_overdue();
        test_script_refresh();
        test_per_bank();
        test_mr4();
        test_power_down();
        test_self_refresh();
        test_two_ranks();
        test_random();
        test_switch_wait(1'b0);
        test_switch_wait(1'b1);
        test_poll_yield(1'b0);
        test_poll_yield(1'b1);
        test_sp_change();
        test_sp_interval(1'b0);
        test_sp_interval(1'b1);
        test_switch_ok_start();
        test_rank_off(1'b0);
        test_rank_off(1'b1);
        test_hp_defer();
        test_hp_excess();
        test_hp_row_pb();
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase
    if (errors == 0) begin
      $display("TEST %s PASSED", test);
    end else begin
      $error("TEST %s FAILED with %0d errors", test, errors);
    end
    $finish;
  end

endmodule
