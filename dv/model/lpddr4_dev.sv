module lpddr4_dev
  import fly_pkg::*;
#(
    parameter int         CHANNEL        = 0,
    parameter int         RANKS          = NUM_RANKS,
    parameter int         BANKS          = NUM_BANKS,
    parameter bit         CHECK_CAS_ROW  = 1'b0,
    parameter real        MR4_GRACE_NS   = 10000.0,
    parameter real        RETENTION_REFI = 20.0,
    parameter logic [7:0] FILL_BYTE      = 8'h00,
    parameter bit         SELF_TEST      = 1'b0
) (
    input logic clk,
    input logic dram_reset_n,

    // configuration
    input     logic                          byte_mode,
    input     logic                          ref_per_bank,
    input     timing_t                       tim,
    input var real                           tck_ns,
    input     logic    [RANKS-1:0][1:0][7:0] mr4,

    // command from the phy
    input logic              cmd_valid,
    input logic [       3:0] cmd,
    input logic [ RANKS-1:0] cs,
    input logic [BANK_W-1:0] bank,
    input logic [ ROW_W-1:0] row,
    input logic [ COL_W-1:0] col,
    input logic [  MA_W-1:0] ma,
    input logic [  OP_W-1:0] op,

    // write burst from the phy
    input logic                    wr_valid,
    input logic [     CHUNK_W-1:0] wr_data,
    input logic [CHUNK_STRB_W-1:0] wr_mask,

    // read burst to the phy
    output logic               rd_valid,
    output logic [CHUNK_W-1:0] rd_data,

    // status
    output logic        [RANKS-1:0] fsp_op,
    output logic        [RANKS-1:0] fsp_wr,
    output int unsigned             violations
);

  localparam real NEVER = -1.0e12;
  localparam real EPS = 0.001;
  localparam int MR_COUNT = 64;
  localparam int MR_FSP = 13;
  localparam int MR_TEMP = 4;

  typedef struct packed {
    logic [7:0]       rank;
    logic [7:0]       bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } burst_addr_t;

  // bank state
  bit                        bank_open   [RANKS]           [   BANKS];
  logic        [  ROW_W-1:0] open_row    [RANKS]           [   BANKS];
  real                       t_act       [RANKS]           [   BANKS];
  real                       t_rd        [RANKS]           [   BANKS];
  real                       t_wr        [RANKS]           [   BANKS];
  logic        [        3:0] c_wr        [RANKS]           [   BANKS];
  real                       t_pre       [RANKS]           [   BANKS];
  real                       t_refpb     [RANKS]           [   BANKS];
  bit                        round_done  [RANKS]           [   BANKS];

  // rank state
  real                       t_act_rank  [RANKS];
  int                        act_bank    [RANKS];
  real                       t_faw       [RANKS]           [       4];
  real                       t_rd_rank   [RANKS];
  real                       t_wr_rank   [RANKS];
  logic        [        3:0] c_wr_rank   [RANKS];
  real                       t_refpb_rank[RANKS];
  int                        refpb_bank  [RANKS];
  real                       t_preab     [RANKS];
  real                       t_refab     [RANKS];
  real                       t_pde       [RANKS];
  real                       t_pdx       [RANKS];
  real                       t_sre       [RANKS];
  real                       t_srx       [RANKS];
  real                       t_mrr       [RANKS];
  real                       t_mrw       [RANKS];
  logic        [        3:0] c_mrw       [RANKS];
  real                       t_zq_start  [RANKS];
  real                       t_zq_latch  [RANKS];
  bit                        in_pd       [RANKS];
  bit                        in_sr       [RANKS];
  bit                        zq_started  [RANKS];
  bit                        zq_done     [RANKS];

  // channel data bus
  real                       t_rd_ch;
  real                       t_cas_ch;
  logic        [        3:0] c_cas_ch;
  int                        cas_rank;

  // refresh accounting, debt in units of the refresh mode
  bit                        account_on  [RANKS];
  real                       debt        [RANKS];
  bit                        debt_flag   [RANKS];
  real                       since_ref   [RANKS]           [   BANKS];
  bit                        retain_flag [RANKS]           [   BANKS];
  int                        rate_now    [RANKS];
  int                        rate_seen   [RANKS];
  real                       t_rate_seen [RANKS];
  int                        rate_acct   [RANKS];
  real                       t_derate_on [RANKS];
  int                        derate_edges;
  int                        rate_next   [RANKS];
  real                       t_rate_next [RANKS];
  real                       t_update;

  // mode registers
  logic        [        7:0] mr_common   [RANKS]           [MR_COUNT];
  logic        [        7:0] mr_set      [RANKS]           [       2] [MR_COUNT];
  int                        fsp_switches[RANKS];

  // storage
  logic        [CHUNK_W-1:0] mem         [logic    [31:0]];
  burst_addr_t               wr_pending  [    $];

  int                        rule_count  [string];
  bit                        started;
  real                       now;
  logic                      rd_next;
  logic        [CHUNK_W-1:0] rd_burst;

  // reporting

  function automatic string cmd_name(logic [3:0] code);
    cmd_e  kind;
    string name;
    kind = cmd_e'(code);
    name = kind.name();
    if (name.len() > 4) return name.substr(4, name.len() - 1);
    return $sformatf("CMD%0d", code);
  endfunction

  function automatic string at_now(logic [3:0] code);
    return $sformatf("%s at %0.3f ns", cmd_name(code), now);
  endfunction

  function automatic void violation(string rule, int rank, int bank_index, string detail);
    string message;
    violations++;
    if (rule_count.exists(rule)) rule_count[rule]++;
    else rule_count[rule] = 1;
    if (bank_index < 0)
      message = $sformatf("lpddr4 ch%0d rank%0d %s: %s", CHANNEL, rank, rule, detail);
    else
      message = $sformatf(
          "lpddr4 ch%0d rank%0d bank%0d %s: %s", CHANNEL, rank, bank_index, rule, detail
      );
    // a self-test plants its violations, so they are printed without failing the run
    if (SELF_TEST) $display("%s", message);
    else $error("%s", message);
  endfunction

  function automatic int count_of(string rule);
    return rule_count.exists(rule) ? rule_count[rule] : 0;
  endfunction

  function automatic void clear_counts();
    rule_count.delete();
    violations = 0;
  endfunction

  function automatic real ns(int cycles);
    return real'(cycles) * tck_ns;
  endfunction

  // spacing rule: command now must be at least need ns after earlier
  function automatic void spacing(string rule, int rank, int bank_index, logic [3:0] earlier,
                                  real t_earlier, real need, logic [3:0] later);
    string now_text;
    string earlier_text;
    if (t_earlier <= NEVER) return;

    // pairs that straddle the MR4 read that turned derating on, spaced within two cycles of the derated value
    if (rule inside {"rcd", "rp_pb", "rp_ab", "ras", "rc", "rrd"} && derated(rank) &&
        t_earlier < t_derate_on[rank] && now - t_earlier < need + 2.0 * tck_ns + EPS) begin
      derate_edges++;
    end
    if (now - t_earlier + EPS < need) begin
      now_text = at_now(later);
      earlier_text = $sformatf("%s at %0.3f ns", cmd_name(earlier), t_earlier);
      violation(
          rule, rank, bank_index, $sformatf(
          "%s is %0.3f ns after %s, needs %0.3f ns", now_text, now - t_earlier, earlier_text, need
          ));
    end
  endfunction

  function automatic void state_error(string rule, int rank, int bank_index, logic [3:0] earlier,
                                      real t_earlier, logic [3:0] later);
    string now_text;
    string earlier_text;
    now_text = at_now(later);
    earlier_text = $sformatf("%s at %0.3f ns", cmd_name(earlier), t_earlier);
    if (t_earlier <= NEVER) violation(rule, rank, bank_index, now_text);
    else violation(rule, rank, bank_index, {now_text, " after ", earlier_text});
  endfunction

  // refresh rate of an mr4 code, as a multiple of the interval
  function automatic real rate_scale(int code);
    case (code)
      0, 1: return 4.0;
      2: return 2.0;
      3: return 1.0;
      4: return 0.5;
      default: return 0.25;
    endcase
  endfunction

  function automatic bit derated(int rank);
    return rate_now[rank] >= 6;
  endfunction

  function automatic real derated_ns(int cycles, int adder, int rank);
    return ns(derated(rank) ? cycles + adder : cycles);
  endfunction

  function automatic int die_rate(int rank);
    int rate;
    rate = int'(mr4[rank][0][2:0]);
    if (byte_mode && int'(mr4[rank][1][2:0]) > rate) rate = int'(mr4[rank][1][2:0]);
    return rate;
  endfunction

  // backdoor

  function automatic logic [31:0] mem_key(int rank, int bank_index, logic [ROW_W-1:0] row_index,
                                          logic [COL_W-1:0] col_index);
    return {3'd0, 2'(rank), 3'(bank_index), row_index, col_index};
  endfunction

  function automatic logic [CHUNK_W-1:0] peek(int rank, int bank_index, logic [ROW_W-1:0] row_index,
                                              logic [COL_W-1:0] col_index);
    logic [31:0] key;
    key = mem_key(rank, bank_index, row_index, col_index);
    if (mem.exists(key)) return mem[key];
    return {CHUNK_BYTES{FILL_BYTE}};
  endfunction

  function automatic void poke(int rank, int bank_index, logic [ROW_W-1:0] row_index,
                               logic [COL_W-1:0] col_index, logic [CHUNK_W-1:0] data);
    mem[mem_key(rank, bank_index, row_index, col_index)] = data;
  endfunction

  function automatic logic [7:0] mr_value(int rank, int fsp, int address);
    if (address == MR_TEMP) return mr4[rank][0];
    if (fsp_dependent(address)) return mr_set[rank][fsp][address];
    return mr_common[rank][address];
  endfunction

  function automatic int fsp_switch_count(int rank);
    return fsp_switches[rank];
  endfunction

  function automatic bit fsp_dependent(int address);
    return address inside {1, 2, 3, 11, 12, 14, 22};
  endfunction

  // reset

  function automatic void reset_state();
    for (int r = 0; r < RANKS; r++) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_open[r][b] = 1'b0;
        open_row[r][b] = '0;
        t_act[r][b] = NEVER;
        t_rd[r][b] = NEVER;
        t_wr[r][b] = NEVER;
        c_wr[r][b] = CMD_WR;
        t_pre[r][b] = NEVER;
        t_refpb[r][b] = NEVER;
        round_done[r][b] = 1'b0;
        since_ref[r][b] = 0.0;
        retain_flag[r][b] = 1'b0;
      end
      t_act_rank[r] = NEVER;
      act_bank[r]   = -1;
      for (int k = 0; k < 4; k++) t_faw[r][k] = NEVER;
      t_rd_rank[r] = NEVER;
      t_wr_rank[r] = NEVER;
      c_wr_rank[r] = CMD_WR;
      t_refpb_rank[r] = NEVER;
      refpb_bank[r] = -1;
      t_preab[r] = NEVER;
      t_refab[r] = NEVER;
      t_pde[r] = NEVER;
      t_pdx[r] = NEVER;
      t_sre[r] = NEVER;
      t_srx[r] = NEVER;
      t_mrr[r] = NEVER;
      t_mrw[r] = NEVER;
      c_mrw[r] = CMD_MRW;
      t_zq_start[r] = NEVER;
      t_zq_latch[r] = NEVER;
      in_pd[r] = 1'b0;
      in_sr[r] = 1'b0;
      zq_started[r] = 1'b0;
      zq_done[r] = 1'b0;
      account_on[r] = 1'b0;
      debt[r] = 0.0;
      debt_flag[r] = 1'b0;
      rate_now[r] = 3;
      rate_seen[r] = 3;
      t_rate_seen[r] = now;
      rate_acct[r] = 3;
      t_derate_on[r] = NEVER;
      rate_next[r] = -1;
      t_rate_next[r] = now;
      fsp_switches[r] = 0;
      for (int a = 0; a < MR_COUNT; a++) begin
        mr_common[r][a] = '0;
        mr_set[r][0][a] = '0;
        mr_set[r][1][a] = '0;
      end
    end
    t_rd_ch  = NEVER;
    t_cas_ch = NEVER;
    c_cas_ch = CMD_RD;
    cas_rank = -1;
    mem.delete();
    wr_pending.delete();
    t_update = now;
  endfunction

  // refresh accounting

  function automatic void refresh_time();
    real dt;
    real interval;
    real refi_ns;
    dt = now - t_update;
    t_update = now;
    for (int r = 0; r < RANKS; r++) begin
      if (die_rate(r) != rate_seen[r]) begin
        rate_seen[r]   = die_rate(r);
        t_rate_seen[r] = now;
      end
      if (rate_now[r] != rate_seen[r] && now - t_rate_seen[r] >= MR4_GRACE_NS) begin
        rate_now[r] = rate_seen[r];
        rate_next[r] = rate_now[r];
        t_rate_next[r] = now;
      end
      if (rate_next[r] >= 0 && now >= t_rate_next[r]) begin
        rate_change(r);
      end
      if (!account_on[r] || in_sr[r]) continue;
      refi_ns  = ns(int'(tim.refi)) * rate_scale(rate_acct[r]);
      interval = ref_per_bank ? ns(int'(tim.refi_pb)) * rate_scale(rate_acct[r]) : refi_ns;
      if (interval > 0.0) debt[r] += dt / interval;
      if (debt[r] >= 9.0 && !debt_flag[r]) begin
        debt_flag[r] = 1'b1;
        violation("refresh_postponed", r, -1, $sformatf(
                  "more than eight refreshes postponed at %0.3f ns", now));
      end
      for (int b = 0; b < BANKS; b++) begin
        if (refi_ns > 0.0) since_ref[r][b] += dt / refi_ns;
        if (since_ref[r][b] > RETENTION_REFI && !retain_flag[r][b]) begin
          retain_flag[r][b] = 1'b1;
          violation("retention", r, b, $sformatf(
                    "not refreshed for %0.1f refresh intervals at %0.3f ns", since_ref[r][b], now));
        end
      end
    end
  endfunction

  // A controller takes a new rate when the MR4 data returns and cuts its running interval count to the new
  // interval, so the progress toward the next unit is cut the same way here.
  function automatic void rate_change(int rank);
    real progress;
    real remaining;
    if (rate_scale(rate_next[rank]) < rate_scale(rate_acct[rank])) begin
      progress = debt[rank] - $floor(debt[rank]);
      remaining = (1.0 - progress) * rate_scale(rate_acct[rank]) / rate_scale(rate_next[rank]);
      if (remaining > 1.0) debt[rank] = $floor(debt[rank]);
      else debt[rank] = $floor(debt[rank]) + 1.0 - remaining;
    end
    rate_acct[rank] = rate_next[rank];
    rate_next[rank] = -1;
  endfunction

  function automatic void pay(int rank, real amount);
    debt[rank] -= amount;
    if (debt[rank] < -8.0) debt[rank] = -8.0;
    if (debt[rank] < 9.0) debt_flag[rank] = 1'b0;
  endfunction

  function automatic void refreshed(int rank, int bank_index);
    since_ref[rank][bank_index]   = 0.0;
    retain_flag[rank][bank_index] = 1'b0;
  endfunction

  // checks shared by every command

  function automatic bit rank_state_ok(int r, logic [3:0] c);
    if (in_sr[r] && c != CMD_SRX) begin
      state_error("self_refresh", r, -1, CMD_SRE, t_sre[r], c);
      return 1'b0;
    end
    if (in_pd[r] && c != CMD_PDX) begin
      state_error("power_down", r, -1, CMD_PDE, t_pde[r], c);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void any_command_rules(int r, logic [3:0] c);
    spacing("rfc_ab", r, -1, CMD_REFAB, t_refab[r], ns(int'(tim.rfc_ab)), c);
    spacing("rp_ab", r, -1, CMD_PREAB, t_preab[r], derated_ns(int'(tim.rp_ab), int'(tim.d_rp), r),
            c);
    spacing("xp", r, -1, CMD_PDX, t_pdx[r], ns(int'(tim.xp)), c);
    spacing("mrr", r, -1, CMD_MRR, t_mrr[r], ns(int'(tim.mrr)), c);
    spacing("mrw", r, -1, c_mrw[r], t_mrw[r], ns(int'(tim.mrw)), c);
    spacing("xsr", r, -1, CMD_SRX, t_srx[r], ns(int'(tim.xsr)), c);
    spacing("zqlat", r, -1, CMD_MPC, t_zq_latch[r], ns(int'(tim.zqlat)), c);
  endfunction

  // a bank is idle once closed, its precharge done and no per-bank refresh running
  function automatic void idle_rules(string rule, int r, logic [3:0] c);
    for (int b = 0; b < BANKS; b++) begin
      if (bank_open[r][b]) state_error(rule, r, b, CMD_ACT, t_act[r][b], c);
      spacing("rp_pb", r, b, CMD_PRE, t_pre[r][b], derated_ns(int'(tim.rp_pb), int'(tim.d_rp), r),
              c);
      spacing("rfc_pb", r, b, CMD_REFPB, t_refpb[r][b], ns(int'(tim.rfc_pb)), c);
    end
  endfunction

  function automatic void close_rules(int r, int b, logic [3:0] c);
    spacing("ras", r, b, CMD_ACT, t_act[r][b], derated_ns(int'(tim.ras), int'(tim.d_ras), r), c);
    spacing("rtp", r, b, CMD_RD, t_rd[r][b], ns(int'(tim.rtp)), c);
    spacing("wtp", r, b, c_wr[r][b], t_wr[r][b], ns(int'(tim.wtp)), c);
  endfunction

  // commands

  function automatic void do_act(int r, int b);
    if (!zq_done[r]) state_error("zq_order", r, b, CMD_MPC, t_zq_start[r], CMD_ACT);
    if (bank_open[r][b]) state_error("act_open", r, b, CMD_ACT, t_act[r][b], CMD_ACT);
    spacing("rc", r, b, CMD_ACT, t_act[r][b], derated_ns(int'(tim.rc), int'(tim.d_rc), r), CMD_ACT);
    spacing("rp_pb", r, b, CMD_PRE, t_pre[r][b], derated_ns(int'(tim.rp_pb), int'(tim.d_rp), r),
            CMD_ACT);
    spacing("rfc_pb", r, b, CMD_REFPB, t_refpb[r][b], ns(int'(tim.rfc_pb)), CMD_ACT);
    if (act_bank[r] != b) begin
      spacing("rrd", r, b, CMD_ACT, t_act_rank[r], derated_ns(int'(tim.rrd), int'(tim.d_rrd), r),
              CMD_ACT);
    end
    if (refpb_bank[r] != b)
      spacing("pbr2act", r, b, CMD_REFPB, t_refpb_rank[r], ns(int'(tim.pbr2act)), CMD_ACT);
    spacing("faw", r, b, CMD_ACT, t_faw[r][0], ns(int'(tim.faw)), CMD_ACT);

    bank_open[r][b] = 1'b1;
    open_row[r][b] = row;
    t_act[r][b] = now;
    t_act_rank[r] = now;
    act_bank[r] = b;
    for (int k = 0; k < 3; k++) t_faw[r][k] = t_faw[r][k+1];
    t_faw[r][3] = now;
    if (zq_done[r]) account_on[r] = 1'b1;
  endfunction

  function automatic void do_cas(int r, int b, logic [3:0] c);
    bit is_read;
    is_read = (c == CMD_RD);
    if (!bank_open[r][b]) begin
      state_error("cas_closed", r, b, CMD_PRE, t_pre[r][b], c);
    end else if (CHECK_CAS_ROW && open_row[r][b] != row) begin
      violation("cas_row", r, b, $sformatf(
                "%s to row 0x%0h, open row 0x%0h", at_now(c), row, open_row[r][b]));
    end
    spacing("rcd", r, b, CMD_ACT, t_act[r][b], derated_ns(int'(tim.rcd), int'(tim.d_rcd), r), c);
    if (is_read) begin
      spacing("wtr", r, b, c_wr_rank[r], t_wr_rank[r], ns(int'(tim.wtr)), c);
      spacing("ccd", r, b, CMD_RD, t_rd_rank[r], ns(int'(tim.ccd)), c);
    end else begin
      spacing("rtw", r, b, CMD_RD, t_rd_ch, ns(int'(tim.rtw)), c);
      spacing("ccd", r, b, c_wr_rank[r], t_wr_rank[r], ns(int'(tim.ccd)), c);
      if (c == CMD_MWR) spacing("ccdmw", r, b, c_wr[r][b], t_wr[r][b], ns(int'(tim.ccdmw)), c);
    end
    if (cas_rank >= 0 && cas_rank != r)
      spacing("rtrs", r, b, c_cas_ch, t_cas_ch, ns(int'(tim.rtrs)), c);

    t_cas_ch = now;
    c_cas_ch = c;
    cas_rank = r;
    if (is_read) begin
      t_rd[r][b] = now;
      t_rd_rank[r] = now;
      t_rd_ch = now;
      rd_next = 1'b1;
      rd_burst = peek(r, b, open_row[r][b], col);
    end else begin
      t_wr[r][b]   = now;
      c_wr[r][b]   = c;
      t_wr_rank[r] = now;
      c_wr_rank[r] = c;
      wr_pending.push_back('{rank: 8'(r), bank: 8'(b), row: open_row[r][b], col: col});
    end
  endfunction

  function automatic void do_pre(int r, int b, logic [3:0] c);
    if (!bank_open[r][b]) return;
    close_rules(r, b, c);
    bank_open[r][b] = 1'b0;
    t_pre[r][b] = now;
  endfunction

  function automatic void do_refpb(int r, int b);
    bit all_done;
    if (bank_open[r][b]) state_error("refpb_open", r, b, CMD_ACT, t_act[r][b], CMD_REFPB);
    spacing("rp_pb", r, b, CMD_PRE, t_pre[r][b], derated_ns(int'(tim.rp_pb), int'(tim.d_rp), r),
            CMD_REFPB);
    spacing("rfc_pb", r, b, CMD_REFPB, t_refpb[r][b], ns(int'(tim.rfc_pb)), CMD_REFPB);
    spacing("pbr2pbr", r, b, CMD_REFPB, t_refpb_rank[r], ns(int'(tim.pbr2pbr)), CMD_REFPB);
    if (round_done[r][b]) state_error("refpb_round", r, b, CMD_REFPB, t_refpb[r][b], CMD_REFPB);

    t_refpb[r][b] = now;
    t_refpb_rank[r] = now;
    refpb_bank[r] = b;
    round_done[r][b] = 1'b1;
    all_done = 1'b1;
    for (int k = 0; k < BANKS; k++) all_done &= round_done[r][k];
    if (all_done) begin
      for (int k = 0; k < BANKS; k++) round_done[r][k] = 1'b0;
    end
    if (zq_done[r]) account_on[r] = 1'b1;
    if (account_on[r]) pay(r, ref_per_bank ? 1.0 : 1.0 / real'(BANKS));
    refreshed(r, b);
  endfunction

  function automatic void do_refab(int r);
    idle_rules("refab_open", r, CMD_REFAB);
    t_refab[r] = now;
    for (int b = 0; b < BANKS; b++) begin
      round_done[r][b] = 1'b0;
      refreshed(r, b);
    end
    if (zq_done[r]) account_on[r] = 1'b1;
    if (account_on[r]) pay(r, ref_per_bank ? real'(BANKS) : 1.0);
  endfunction

  function automatic void do_mrw(int r);
    logic [7:0] old;
    if (int'(ma) == MR_FSP) begin
      old = mr_common[r][MR_FSP];
      mr_common[r][MR_FSP] = op;
      if (old[7] != op[7]) fsp_switches[r]++;
    end else if (fsp_dependent(int'(ma))) begin
      mr_set[r][mr_common[r][MR_FSP][6]][ma] = op;
    end else begin
      mr_common[r][ma] = op;
    end
    t_mrw[r] = now;
    c_mrw[r] = CMD_MRW;
  endfunction

  function automatic void do_mrr(int r);
    logic [7:0] die0;
    logic [7:0] die1;
    logic [CHUNK_W-1:0] burst;
    if (int'(ma) == MR_TEMP) begin
      die0 = mr4[r][0];
      die1 = mr4[r][1];
      if (!derated(r) && rate_seen[r] >= 6) t_derate_on[r] = now;
      rate_now[r] = rate_seen[r];
      rate_next[r] = rate_seen[r];
      t_rate_next[r] = now + ns(int'(tim.rddata_en) + int'(tim.rdlat) + 4);
    end else begin
      die0 = mr_value(r, int'(mr_common[r][MR_FSP][6]), int'(ma));
      die1 = die0;
    end
    burst = {CHUNK_BYTES{~die0}};
    burst[7:0] = die0;
    if (byte_mode) burst[15:8] = die1;
    rd_next  = 1'b1;
    rd_burst = burst;
    t_mrr[r] = now;
  endfunction

  function automatic void do_mpc(int r);
    if (op == MPC_ZQCAL_START) begin
      zq_started[r] = 1'b1;
      t_zq_start[r] = now;
    end else if (op == MPC_ZQCAL_LATCH) begin
      if (!zq_started[r]) begin
        state_error("zq_order", r, -1, CMD_MPC, NEVER, CMD_MPC);
      end else begin
        spacing("zqcal", r, -1, CMD_MPC, t_zq_start[r], ns(int'(tim.zqcal)), CMD_MPC);
        zq_done[r] = 1'b1;
      end
      zq_started[r] = 1'b0;
      t_zq_latch[r] = now;
    end else begin
      violation("bad_command", r, -1, $sformatf("MPC at %0.3f ns with operand 0x%02h", now, op));
    end
    t_mrw[r] = now;
    c_mrw[r] = CMD_MPC;
  endfunction

  function automatic void command();
    logic [3:0] c;
    int b;
    bit uses_bank;
    c = cmd;
    b = int'(bank);
    uses_bank = c inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR, CMD_PRE, CMD_REFPB};
    if ($isunknown({cmd, cs}) || (uses_bank && $isunknown(bank))) begin
      violation("unknown_field", 0, -1, $sformatf("command fields unknown at %0.3f ns", now));
      return;
    end
    if (c == CMD_NOP || cs == '0) begin
      violation("bad_command", 0, -1, $sformatf("%s with cs 'b%b", at_now(c), cs));
      return;
    end
    if (!uses_bank) b = 0;
    if (b >= BANKS) begin
      violation("bad_command", 0, -1, $sformatf("%s to bank %0d at %0.3f ns", cmd_name(c), b, now));
      return;
    end
    if (c inside {CMD_RD, CMD_WR, CMD_MWR, CMD_MRR} && !$onehot(cs)) begin
      violation("bad_command", 0, -1, $sformatf(
                "%s to several ranks ('b%b) at %0.3f ns", cmd_name(c), cs, now));
      return;
    end

    for (int r = 0; r < RANKS; r++) begin
      if (!cs[r]) continue;
      if (!rank_state_ok(r, c)) continue;
      any_command_rules(r, c);
      case (c)
        CMD_ACT: do_act(r, b);
        CMD_RD, CMD_WR, CMD_MWR: do_cas(r, b, c);
        CMD_PRE: do_pre(r, b, c);
        CMD_PREAB: begin
          for (int k = 0; k < BANKS; k++) do_pre(r, k, c);
          t_preab[r] = now;
        end
        CMD_REFPB: do_refpb(r, b);
        CMD_REFAB: do_refab(r);
        CMD_SRE: begin
          idle_rules("sre_open", r, c);
          in_sr[r] = 1'b1;
          t_sre[r] = now;
        end
        CMD_SRX: begin
          if (!in_sr[r]) begin
            state_error("srx_state", r, -1, CMD_SRX, t_srx[r], c);
          end else begin
            spacing("cke", r, -1, CMD_SRE, t_sre[r], ns(int'(tim.cke)), c);
            // self-refresh refreshed every bank, so a new per-bank round starts
            for (int k = 0; k < BANKS; k++) begin
              refreshed(r, k);
              round_done[r][k] = 1'b0;
            end
          end
          in_sr[r] = 1'b0;
          t_srx[r] = now;
        end
        CMD_PDE: begin
          in_pd[r] = 1'b1;
          t_pde[r] = now;
        end
        CMD_PDX: begin
          if (!in_pd[r]) begin
            state_error("pdx_state", r, -1, CMD_PDX, t_pdx[r], c);
          end else begin
            spacing("cke", r, -1, CMD_PDE, t_pde[r], ns(int'(tim.cke)), c);
          end
          in_pd[r] = 1'b0;
          t_pdx[r] = now;
        end
        CMD_MRW: do_mrw(r);
        CMD_MRR: do_mrr(r);
        CMD_MPC: do_mpc(r);
        default: ;
      endcase
    end
  endfunction

  function automatic void write_burst();
    burst_addr_t target;
    logic [CHUNK_W-1:0] data;
    if (wr_pending.size() == 0) begin
      violation("write_data", 0, -1, $sformatf("write data at %0.3f ns without a WR or MWR", now));
      return;
    end
    target = wr_pending.pop_front();
    data   = peek(int'(target.rank), int'(target.bank), target.row, target.col);
    for (int i = 0; i < CHUNK_BYTES; i++) begin
      if (!wr_mask[i]) data[8*i+:8] = wr_data[8*i+:8];
    end
    poke(int'(target.rank), int'(target.bank), target.row, target.col, data);
  endfunction

  always @(posedge clk) begin
    now = $realtime / 1.0ns;
    if (!started) begin
      started = 1'b1;
      reset_state();
    end
    rd_next  = 1'b0;
    rd_burst = '0;
    if (dram_reset_n !== 1'b1) begin
      if (cmd_valid === 1'b1) begin
        violation("dram_reset", 0, -1, $sformatf(
                  "%s at %0.3f ns while dram_reset_n is low", cmd_name(cmd), now));
      end
      reset_state();
    end else begin
      refresh_time();
      if (wr_valid) write_burst();
      if ($isunknown(cmd_valid)) begin
        violation("unknown_field", 0, -1, $sformatf("phy_cmd_valid unknown at %0.3f ns", now));
      end else if (cmd_valid) begin
        command();
      end
    end
    rd_valid <= rd_next;
    rd_data  <= rd_burst;
  end

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      fsp_op[r] = mr_common[r][MR_FSP][7];
      fsp_wr[r] = mr_common[r][MR_FSP][6];
    end
  end

endmodule
