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
    parameter bit         SELF_TEST      = 1'b0,
    parameter int         CK_PER_CLK     = 4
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
    output logic                    rd_valid,
    output logic [     CHUNK_W-1:0] rd_data,
    output logic [CHUNK_STRB_W-1:0] rd_dmi,

    // training primitives and the dies' dqs-to-dq delay from the phy
    input  logic                        prim_valid,
    input  logic [      2:0]            prim,
    input  logic [RANKS-1:0][1:0][31:0] dqs2dq_fs,
    output logic                        echo_valid,
    output logic [      5:0]            echo,
    output logic [RANKS-1:0]            cbt_mode,
    output logic [RANKS-1:0]            wl_mode,
    output logic [RANKS-1:0][7:0]       vref_ca,
    output logic [RANKS-1:0][7:0]       vref_dq,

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
  localparam int MR_WL = 2;
  localparam int MR_VREF_CA = 12;
  localparam int MR_VREF_DQ = 14;
  localparam int MR_INV_LO = 15;
  localparam int MR_OSC_LO = 18;
  localparam int MR_OSC_HI = 19;
  localparam int MR_INV_HI = 20;
  localparam int MR_OSC_RUN = 23;
  localparam int MR_PAT_A = 32;
  localparam int MR_PAT_B = 40;
  localparam int FIFO_LEN = 5;
  localparam int BURST_BEATS = 16;
  localparam logic [7:0] FIFO_BANK = 8'hff;

  // training operands and primitives
  localparam logic [OP_W-1:0] MPC_RD_FIFO = 8'h41;
  localparam logic [OP_W-1:0] MPC_RD_DQCAL = 8'h43;
  localparam logic [OP_W-1:0] MPC_WR_FIFO = 8'h47;
  localparam logic [OP_W-1:0] MPC_OSC_START = 8'h4b;
  localparam logic [OP_W-1:0] MPC_OSC_STOP = 8'h4d;
  localparam logic [2:0] PRIM_CBT_ENTER = 3'd1;
  localparam logic [2:0] PRIM_CBT_PAT = 3'd2;
  localparam logic [2:0] PRIM_CBT_VREF = 3'd3;
  localparam logic [2:0] PRIM_CBT_EXIT = 3'd4;
  localparam logic [2:0] PRIM_WL_PULSE = 3'd5;

  typedef logic [CHUNK_STRB_W-1:0] dmi_t;

  typedef struct packed {
    logic [7:0]       rank;
    logic [7:0]       bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } burst_addr_t;

  // bank state
  bit                        bank_open    [RANKS]           [   BANKS];
  logic        [  ROW_W-1:0] open_row     [RANKS]           [   BANKS];
  real                       t_act        [RANKS]           [   BANKS];
  real                       t_rd         [RANKS]           [   BANKS];
  real                       t_wr         [RANKS]           [   BANKS];
  logic        [        3:0] c_wr         [RANKS]           [   BANKS];
  real                       t_pre        [RANKS]           [   BANKS];
  real                       t_refpb      [RANKS]           [   BANKS];
  bit                        round_done   [RANKS]           [   BANKS];

  // rank state
  real                       t_act_rank   [RANKS];
  int                        act_bank     [RANKS];
  real                       t_faw        [RANKS]           [       4];
  real                       t_rd_rank    [RANKS];
  real                       t_wr_rank    [RANKS];
  logic        [        3:0] c_wr_rank    [RANKS];
  real                       t_refpb_rank [RANKS];
  int                        refpb_bank   [RANKS];
  real                       t_preab      [RANKS];
  real                       t_refab      [RANKS];
  real                       t_pde        [RANKS];
  real                       t_pdx        [RANKS];
  real                       t_sre        [RANKS];
  real                       t_srx        [RANKS];
  real                       t_mrr        [RANKS];
  real                       t_mrw        [RANKS];
  logic        [        3:0] c_mrw        [RANKS];
  real                       t_zq_start   [RANKS];
  real                       t_zq_latch   [RANKS];
  bit                        in_pd        [RANKS];
  bit                        in_sr        [RANKS];
  bit                        zq_started   [RANKS];
  bit                        zq_done      [RANKS];

  // channel data bus
  real                       t_rd_ch;
  real                       t_cas_ch;
  logic        [        3:0] c_cas_ch;
  int                        cas_rank;

  // refresh accounting, debt in units of the refresh mode
  bit                        account_on   [RANKS];
  real                       debt         [RANKS];
  bit                        debt_flag    [RANKS];
  real                       since_ref    [RANKS]           [   BANKS];
  bit                        retain_flag  [RANKS]           [   BANKS];
  int                        rate_now     [RANKS];
  int                        rate_seen    [RANKS];
  real                       t_rate_seen  [RANKS];
  int                        rate_acct    [RANKS];
  real                       t_derate_on  [RANKS];
  int                        derate_edges;
  int                        rate_next    [RANKS];
  real                       t_rate_next  [RANKS];
  real                       t_update;

  // mode registers
  logic        [        7:0] mr_common    [RANKS]           [MR_COUNT];
  logic        [        7:0] mr_set       [RANKS]           [       2] [MR_COUNT];
  int                        fsp_switches [RANKS];

  // training state
  bit                        cbt_on       [RANKS];
  bit                        cbt_signal   [RANKS];
  bit                        wl_on        [RANKS];
  real                       t_mrw_only   [RANKS];
  real                       t_cbt_enter  [RANKS];
  real                       t_cbt_exit   [RANKS];
  real                       t_cbt_off    [RANKS];
  real                       t_cbt_pat    [RANKS];
  real                       t_wl_on      [RANKS];
  real                       t_wl_off     [RANKS];
  real                       t_wl_pulse   [RANKS];
  real                       t_mpc_train  [RANKS];
  real                       t_wr_fifo    [RANKS];
  bit                        osc_running  [RANKS];
  real                       t_osc_start  [RANKS];
  real                       t_osc_end    [RANKS];
  real                       osc_run_ns   [RANKS];
  logic        [       15:0] osc_count    [RANKS]           [       2];
  logic        [CHUNK_W-1:0] fifo_data    [RANKS]           [FIFO_LEN];
  dmi_t                      fifo_dmi     [RANKS]           [FIFO_LEN];
  int                        fifo_wr_ptr  [RANKS];
  int                        fifo_rd_ptr  [RANKS];
  int                        fifo_fill    [RANKS];
  real                       train_ns     [string];
  int                        train_nck    [string];
  real                       t_edge;
  real                       tck_dram;

  // storage
  logic        [CHUNK_W-1:0] mem          [logic    [31:0]];
  burst_addr_t               wr_pending   [    $];

  int                        rule_count   [string];
  bit                        started;
  real                       now;
  logic                      rd_next;
  logic        [CHUNK_W-1:0] rd_burst;
  dmi_t                      rd_burst_dmi;
  logic                      echo_next;
  logic        [        5:0] echo_value;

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
    if (rule inside {"rcd", "rp_pb", "rp_ab", "ras", "rc", "rrd"} && derated(
            rank
        ) && t_earlier < t_derate_on[rank] && now - t_earlier < need + 2.0 * tck_ns + EPS) begin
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

  // training timing: a rule needs the larger of its ns and its dram clocks, and 0 and 0 turn it off
  function automatic void set_train_timing(string rule, real limit_ns, int limit_nck);
    train_ns[rule]  = limit_ns;
    train_nck[rule] = limit_nck;
  endfunction

  function automatic void default_train_timing(string rule, real limit_ns, int limit_nck);
    if (!train_ns.exists(rule)) set_train_timing(rule, limit_ns, limit_nck);
  endfunction

  function automatic real train_limit(string rule);
    real by_clock;
    by_clock = real'(train_nck[rule]) * tck_dram;
    return by_clock > train_ns[rule] ? by_clock : train_ns[rule];
  endfunction

  function automatic void train_spacing(string rule, int rank, string earlier, real t_earlier,
                                        string later);
    real need;
    if (t_earlier <= NEVER) return;
    need = rule inside {"rfc_ab", "rp_ab", "mrw", "mrr", "xsr"} ? 0.0 : train_limit(rule);
    case (rule)
      "rfc_ab": need = ns(int'(tim.rfc_ab));
      "rp_ab": need = derated_ns(int'(tim.rp_ab), int'(tim.d_rp), rank);
      "mrw": need = ns(int'(tim.mrw));
      "mrr": need = ns(int'(tim.mrr));
      "xsr": need = ns(int'(tim.xsr));
      default: ;
    endcase
    if (now - t_earlier + EPS < need) begin
      violation(rule, rank, -1, $sformatf(
                "%s at %0.3f ns is %0.3f ns after %s at %0.3f ns, needs %0.3f ns",
                later,
                now,
                now - t_earlier,
                earlier,
                t_earlier,
                need
                ));
    end
  endfunction

  function automatic logic [15:0] osc_value(int rank, int die);
    return osc_count[rank][die];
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
      cbt_on[r] = 1'b0;
      cbt_signal[r] = 1'b0;
      wl_on[r] = 1'b0;
      t_mrw_only[r] = NEVER;
      t_cbt_enter[r] = NEVER;
      t_cbt_exit[r] = NEVER;
      t_cbt_off[r] = NEVER;
      t_cbt_pat[r] = NEVER;
      t_wl_on[r] = NEVER;
      t_wl_off[r] = NEVER;
      t_wl_pulse[r] = NEVER;
      t_mpc_train[r] = NEVER;
      t_wr_fifo[r] = NEVER;
      osc_running[r] = 1'b0;
      t_osc_start[r] = NEVER;
      t_osc_end[r] = NEVER;
      osc_run_ns[r] = 0.0;
      osc_count[r][0] = '0;
      osc_count[r][1] = '0;
      fifo_wr_ptr[r] = 0;
      fifo_rd_ptr[r] = 0;
      fifo_fill[r] = 0;
      for (int k = 0; k < FIFO_LEN; k++) begin
        fifo_data[r][k] = '0;
        fifo_dmi[r][k]  = '0;
      end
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
      progress  = debt[rank] - $floor(debt[rank]);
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
    if (int'(ma) == MR_WL) begin
      if (wl_on[r] && !op[7]) begin
        train_spacing("wl_exit", r, "WL_PULSE", t_wl_pulse[r], "MRW leaving write leveling");
        t_wl_off[r] = now;
      end
      if (!wl_on[r] && op[7]) t_wl_on[r] = now;
      wl_on[r] = op[7];
    end
    if (int'(ma) == MR_FSP) begin
      old = mr_common[r][MR_FSP];
      if (cbt_on[r] && !op[0]) begin
        train_spacing("cbt_exit", r, "CBT_EXIT", t_cbt_exit[r], "MRW leaving CBT");
        t_cbt_off[r] = now;
      end
      cbt_on[r] = op[0];
      mr_common[r][MR_FSP] = op;
      if (old[7] != op[7]) fsp_switches[r]++;
    end else if (fsp_dependent(int'(ma))) begin
      mr_set[r][mr_common[r][MR_FSP][6]][ma] = op;
    end else begin
      mr_common[r][ma] = op;
    end
    t_mrw[r] = now;
    c_mrw[r] = CMD_MRW;
    t_mrw_only[r] = now;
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
    end else if (int'(ma) == MR_OSC_LO || int'(ma) == MR_OSC_HI) begin
      if (osc_running[r]) begin
        violation("osc_state", r, -1, $sformatf(
                  "%s of MR%0d while the oscillator runs", at_now(CMD_MRR), ma));
      end
      train_spacing("osco", r, "oscillator stop", t_osc_end[r], $sformatf("MRR of MR%0d", ma));
      die0 = int'(ma) == MR_OSC_LO ? osc_count[r][0][7:0] : osc_count[r][0][15:8];
      die1 = int'(ma) == MR_OSC_LO ? osc_count[r][1][7:0] : osc_count[r][1][15:8];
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
    end else if (op inside {MPC_RD_FIFO, MPC_RD_DQCAL, MPC_WR_FIFO, MPC_OSC_START, MPC_OSC_STOP})
        begin
      do_mpc_train(r);
    end else begin
      violation("bad_command", r, -1, $sformatf("MPC at %0.3f ns with operand 0x%02h", now, op));
    end
    t_mrw[r] = now;
    c_mrw[r] = CMD_MPC;
  endfunction

  // read dq calibration: beat i carries bit i of {MR40, MR32} on every dq, inverted per dq by MR15 (lane
  // 0) and MR20 (lane 1), and the bit itself on dmi
  function automatic void dqcal_burst(int r);
    logic [15:0] pattern;
    logic [ 7:0] invert;
    pattern = {mr_common[r][MR_PAT_B], mr_common[r][MR_PAT_A]};
    for (int i = 0; i < BURST_BEATS; i++) begin
      for (int l = 0; l < 2; l++) begin
        invert = l == 0 ? mr_common[r][MR_INV_LO] : mr_common[r][MR_INV_HI];
        rd_burst[8*(2*i+l)+:8] = {8{pattern[i]}} ^ invert;
        rd_burst_dmi[2*i+l] = pattern[i];
      end
    end
  endfunction

  function automatic void osc_stop(int r, real t_end);
    real run_fs;
    longint unsigned count;
    run_fs = (t_end - t_osc_start[r]) * 1.0e6;
    for (int d = 0; d < 2; d++) begin
      if ($isunknown(dqs2dq_fs[r][d]) || dqs2dq_fs[r][d] == '0) begin
        osc_count[r][d] = 16'hffff;
      end else begin
        count = longint'($floor(run_fs / (2.0 * real'(dqs2dq_fs[r][d]))));
        osc_count[r][d] = count > 64'hffff ? 16'hffff : 16'(count);
      end
    end
    osc_running[r] = 1'b0;
    t_osc_end[r]   = t_end;
  endfunction

  function automatic void do_mpc_train(int r);
    string later;
    later = $sformatf("MPC 0x%02h", op);
    if (op inside {MPC_RD_FIFO, MPC_RD_DQCAL, MPC_WR_FIFO}) begin
      train_spacing("mpc", r, "training MPC", t_mpc_train[r], later);
      t_mpc_train[r] = now;
    end
    case (op)
      MPC_RD_DQCAL: begin
        rd_next = 1'b1;
        dqcal_burst(r);
      end
      MPC_WR_FIFO: begin
        wr_pending.push_back('{rank: 8'(r), bank: FIFO_BANK, row: '0, col: '0});
        t_wr_fifo[r] = now;
      end
      MPC_RD_FIFO: begin
        train_spacing("wr_rd_fifo", r, "MPC WR FIFO", t_wr_fifo[r], later);
        if (fifo_fill[r] == 0)
          violation("fifo_state", r, -1, $sformatf("%s with the write FIFO empty", later));
        rd_next = 1'b1;
        rd_burst = fifo_data[r][fifo_rd_ptr[r]];
        rd_burst_dmi = fifo_dmi[r][fifo_rd_ptr[r]];
        fifo_rd_ptr[r] = (fifo_rd_ptr[r] + 1) % FIFO_LEN;
      end
      MPC_OSC_START: begin
        if (osc_running[r])
          violation("osc_state", r, -1, $sformatf(
                    "%s at %0.3f ns while the oscillator runs", later, now));
        osc_running[r] = 1'b1;
        t_osc_start[r] = now;
        osc_run_ns[r]  = real'(mr_common[r][MR_OSC_RUN]) * 16.0 * tck_dram;
      end
      // a stop of an idle oscillator is legal and keeps the last count
      default: begin
        if (osc_running[r]) osc_stop(r, now);
      end
    endcase
  endfunction

  // training state and timing of a dram command
  function automatic void training_rules(int r, logic [3:0] c);
    bit train_cmd;
    if (cbt_signal[r] || (cbt_on[r] && c != CMD_MRW)) begin
      violation("cbt_state", r, -1, $sformatf("%s while in command bus training", at_now(c)));
    end
    if (wl_on[r] && c != CMD_MRW) begin
      violation("wl_state", r, -1, $sformatf("%s while in write leveling", at_now(c)));
    end
    train_cmd = (c == CMD_MPC && op inside {MPC_RD_FIFO, MPC_RD_DQCAL, MPC_WR_FIFO, MPC_OSC_START,
                                            MPC_OSC_STOP}) ||
        (c == CMD_MRR && int'(ma) inside {MR_OSC_LO, MR_OSC_HI});
    if (train_cmd) train_spacing("mrd", r, "MRW", t_mrw_only[r], at_now(c));
    if (c != CMD_MRW || int'(ma) != MR_FSP) begin
      train_spacing("cbt_off", r, "MRW leaving CBT", t_cbt_off[r], at_now(c));
    end
    if (c != CMD_MRW || int'(ma) != MR_WL) begin
      train_spacing("wl_off", r, "MRW leaving write leveling", t_wl_off[r], at_now(c));
    end
  endfunction

  function automatic void do_primitive();
    string name;
    if ($isunknown({prim, cs})) begin
      violation("unknown_field", 0, -1, $sformatf("primitive fields unknown at %0.3f ns", now));
      return;
    end
    name = $sformatf("primitive %0d", prim);
    if (!$onehot(
            cs
        ) || !(prim inside {PRIM_CBT_ENTER, PRIM_CBT_PAT, PRIM_CBT_VREF, PRIM_CBT_EXIT,
                            PRIM_WL_PULSE})) begin
      violation("bad_command", 0, -1, $sformatf("%s with cs 'b%b at %0.3f ns", name, cs, now));
      return;
    end
    for (int r = 0; r < RANKS; r++) begin
      if (!cs[r]) continue;
      if (in_sr[r] || in_pd[r]) begin
        violation(in_sr[r] ? "self_refresh" : "power_down", r, -1, $sformatf(
                  "%s at %0.3f ns", name, now));
      end
      train_spacing("rfc_ab", r, "REFab", t_refab[r], name);
      train_spacing("rp_ab", r, "PREab", t_preab[r], name);
      train_spacing("mrr", r, "MRR", t_mrr[r], name);
      train_spacing("xsr", r, "SRX", t_srx[r], name);
      case (prim)
        PRIM_CBT_ENTER: begin
          if (!cbt_on[r] || cbt_signal[r])
            violation("cbt_state", r, -1, $sformatf(
                      "CBT_ENTER at %0.3f ns with MR13 OP[0] %0d", now, cbt_on[r]));
          train_spacing("mrw", r, "MRW", t_mrw_only[r], name);
          train_spacing("mrd", r, "MRW", t_mrw_only[r], name);
          cbt_signal[r]  = 1'b1;
          t_cbt_enter[r] = now;
        end
        PRIM_CBT_PAT, PRIM_CBT_VREF: begin
          if (!cbt_signal[r])
            violation("cbt_state", r, -1, $sformatf("%s outside command bus training", name));
          train_spacing("cbt_entry", r, "CBT_ENTER", t_cbt_enter[r], name);
          if (prim == PRIM_CBT_PAT) begin
            train_spacing("cbt_pattern", r, "CBT_PAT", t_cbt_pat[r], name);
            t_cbt_pat[r] = now;
            echo_next = 1'b1;
            echo_value = cbt_signal[r] ? op[5:0] : 6'd0;
          end else if (cbt_signal[r]) begin
            mr_set[r][mr_common[r][MR_FSP][6]][MR_VREF_CA] = {1'b0, op[6:0]};
          end
        end
        PRIM_CBT_EXIT: begin
          if (!cbt_signal[r])
            violation("cbt_state", r, -1, $sformatf(
                      "CBT_EXIT at %0.3f ns outside command bus training", now));
          cbt_signal[r] = 1'b0;
          t_cbt_exit[r] = now;
        end
        default: begin
          if (!wl_on[r])
            violation("wl_state", r, -1, $sformatf(
                      "WL_PULSE at %0.3f ns outside write leveling", now));
          train_spacing("wl_entry", r, "MRW entering write leveling", t_wl_on[r], name);
          train_spacing("wl_pulse", r, "WL_PULSE", t_wl_pulse[r], name);
          t_wl_pulse[r] = now;
        end
      endcase
    end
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
      training_rules(r, c);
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

  function automatic void fifo_write(int r);
    fifo_data[r][fifo_wr_ptr[r]] = wr_data;
    fifo_dmi[r][fifo_wr_ptr[r]] = wr_mask;
    fifo_wr_ptr[r] = (fifo_wr_ptr[r] + 1) % FIFO_LEN;
    if (fifo_fill[r] < FIFO_LEN) fifo_fill[r]++;
  endfunction

  function automatic void write_burst();
    burst_addr_t target;
    logic [CHUNK_W-1:0] data;
    if (wr_pending.size() == 0) begin
      violation("write_data", 0, -1, $sformatf("write data at %0.3f ns without a WR or MWR", now));
      return;
    end
    target = wr_pending.pop_front();
    if (target.bank == FIFO_BANK) begin
      fifo_write(int'(target.rank));
      return;
    end
    data = peek(int'(target.rank), int'(target.bank), target.row, target.col);
    for (int i = 0; i < CHUNK_BYTES; i++) begin
      if (!wr_mask[i]) data[8*i+:8] = wr_data[8*i+:8];
    end
    poke(int'(target.rank), int'(target.bank), target.row, target.col, data);
  endfunction

  always @(posedge clk) begin
    now = $realtime / 1.0ns;
    if (t_edge > 0.0 && now > t_edge) tck_dram = (now - t_edge) / real'(CK_PER_CLK);
    t_edge = now;
    if (!started) begin
      started = 1'b1;
      default_train_timing("mrd", 14.0, 10);
      default_train_timing("mpc", 0.0, 8);
      default_train_timing("wr_rd_fifo", 10.0, 16);
      default_train_timing("osco", 40.0, 8);
      default_train_timing("cbt_entry", 250.0, 0);
      default_train_timing("cbt_exit", 10.0, 0);
      default_train_timing("cbt_off", 14.0, 10);
      default_train_timing("cbt_pattern", 0.0, 8);
      default_train_timing("wl_entry", 0.0, 40);
      default_train_timing("wl_pulse", 20.0, 0);
      default_train_timing("wl_exit", 20.0, 0);
      default_train_timing("wl_off", 14.0, 10);
      reset_state();
    end
    rd_next = 1'b0;
    rd_burst = '0;
    rd_burst_dmi = '0;
    echo_next = 1'b0;
    echo_value = '0;
    if (dram_reset_n !== 1'b1) begin
      if (cmd_valid === 1'b1) begin
        violation("dram_reset", 0, -1, $sformatf(
                  "%s at %0.3f ns while dram_reset_n is low", cmd_name(cmd), now));
      end
      reset_state();
    end else begin
      refresh_time();
      for (int r = 0; r < RANKS; r++) begin
        if (osc_running[r] && osc_run_ns[r] > 0.0 && now >= t_osc_start[r] + osc_run_ns[r])
          osc_stop(r, t_osc_start[r] + osc_run_ns[r]);
      end
      if (wr_valid) write_burst();
      if (prim_valid === 1'b1) do_primitive();
      if ($isunknown(cmd_valid)) begin
        violation("unknown_field", 0, -1, $sformatf("phy_cmd_valid unknown at %0.3f ns", now));
      end else if (cmd_valid) begin
        command();
      end
    end
    rd_valid <= rd_next;
    rd_data <= rd_burst;
    rd_dmi <= rd_burst_dmi;
    echo_valid <= echo_next;
    echo <= echo_value;
  end

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      fsp_op[r] = mr_common[r][MR_FSP][7];
      fsp_wr[r] = mr_common[r][MR_FSP][6];
      cbt_mode[r] = cbt_on[r];
      wl_mode[r] = wl_on[r];
      vref_ca[r] = mr_set[r][cbt_on[r] ? mr_common[r][MR_FSP][6] : mr_common[r][MR_FSP][7]][MR_VREF_CA];
      vref_dq[r] = mr_set[r][mr_common[r][MR_FSP][7]][MR_VREF_DQ];
    end
  end

  // refresh debt per die, in whole intervals of the device clock

  localparam int DIES = 2;
  localparam int OWED_LIMIT = 8;
  localparam int CREDIT_LIMIT = -8;

  typedef struct {
    int     code;
    longint due;
  } rate_report_t;

  bit           owed_on      [RANKS];
  bit           owed_zq      [RANKS];
  bit           owed_in_sr   [RANKS];
  bit           owed_fsp_op  [RANKS];
  bit           owed_round   [RANKS] [BANKS];
  int           owed         [RANKS] [ DIES];
  int           owed_exit    [RANKS] [ DIES];
  bit           owed_expired [RANKS] [ DIES];
  longint       owed_left    [RANKS] [ DIES];
  int           owed_code    [RANKS] [ DIES];
  rate_report_t owed_reports [RANKS] [ DIES] [$];
  longint       owed_cycle;
  real          owed_edge_ns;

  // interval of the die in quarters of a tck_ns cycle
  function automatic longint owed_interval(int code);
    int base;
    base = ref_per_bank ? int'(tim.refi_pb) : int'(tim.refi);
    return longint'(real'(base) * rate_scale(code) * 4.0);
  endfunction

  function automatic void owed_reset();
    for (int r = 0; r < RANKS; r++) begin
      owed_on[r] = 1'b0;
      owed_zq[r] = 1'b0;
      owed_in_sr[r] = 1'b0;
      owed_fsp_op[r] = 1'b0;
      for (int b = 0; b < BANKS; b++) owed_round[r][b] = 1'b0;
      for (int d = 0; d < DIES; d++) begin
        owed[r][d] = 0;
        owed_exit[r][d] = 0;
        owed_expired[r][d] = 1'b0;
        owed_left[r][d] = 0;
        // x1 until the first MR4 report
        owed_code[r][d] = 3;
        owed_reports[r][d].delete();
      end
    end
  endfunction

  // The controller takes a reported rate when the mrr data has reached it. A shorter interval cuts the running
  // count at once. A longer one lets the running count go on to the new interval, which is the most the
  // controller may take, because the interface leaves that case open.
  function automatic void owed_rates();
    longint interval;
    longint previous;
    for (int r = 0; r < RANKS; r++) begin
      for (int d = 0; d < DIES; d++) begin
        while (owed_reports[r][d].size() > 0 && owed_reports[r][d][0].due <= owed_cycle) begin
          previous = owed_interval(owed_code[r][d]);
          owed_code[r][d] = owed_reports[r][d][0].code;
          void'(owed_reports[r][d].pop_front());
          interval = owed_interval(owed_code[r][d]);
          if (!owed_on[r]) continue;
          if (interval < previous) begin
            if (interval < owed_left[r][d]) owed_left[r][d] = interval;
          end else begin
            owed_left[r][d] += interval - previous;
          end
        end
      end
    end
  endfunction

  // the count runs in power-down and stops in self-refresh
  function automatic void owed_time(longint ticks);
    longint interval;
    for (int r = 0; r < RANKS; r++) begin
      for (int d = 0; d < DIES; d++) begin
        owed_expired[r][d] = 1'b0;
        interval = owed_interval(owed_code[r][d]);
        if (!owed_on[r] || owed_in_sr[r] || interval <= 0) continue;
        owed_left[r][d] -= 4 * ticks;
        while (owed_left[r][d] <= 0) begin
          owed_left[r][d] += interval;
          owed[r][d]++;
          owed_expired[r][d] = 1'b1;
        end
      end
    end
  endfunction

  // units owed by a self-refresh exit are paid first
  function automatic void owed_pay(int r, int unit_count, bit above_zero);
    int amount;
    for (int d = 0; d < DIES; d++) begin
      amount = unit_count;
      if (above_zero) begin
        if (owed[r][d] + owed_exit[r][d] <= 0) amount = 0;
        else if (owed[r][d] + owed_exit[r][d] < amount) amount = owed[r][d] + owed_exit[r][d];
      end
      if (owed_exit[r][d] >= amount) begin
        owed_exit[r][d] -= amount;
      end else begin
        owed[r][d] -= amount - owed_exit[r][d];
        owed_exit[r][d] = 0;
      end
      // at most eight refreshes pulled in
      if (owed[r][d] < CREDIT_LIMIT) owed[r][d] = CREDIT_LIMIT;
    end
  endfunction

  function automatic void owed_restart(int r, int debt_units, int exit_units);
    for (int d = 0; d < DIES; d++) begin
      owed[r][d] = debt_units;
      owed_exit[r][d] = exit_units;
      owed_left[r][d] = owed_interval(owed_code[r][d]);
    end
    for (int b = 0; b < BANKS; b++) owed_round[r][b] = 1'b0;
  endfunction

  // a REFpb pays one unit in per-bank mode. In all-bank mode it pays nothing until eight distinct banks have
  // made a round, which pays one unit, because that is all the die has had. A bank already done in the round
  // pays nothing in either mode.
  function automatic void owed_refpb(int r, int b);
    bit all_done;
    if (owed_round[r][b]) return;
    owed_round[r][b] = 1'b1;
    all_done = 1'b1;
    for (int k = 0; k < BANKS; k++) all_done &= owed_round[r][k];
    if (all_done) begin
      for (int k = 0; k < BANKS; k++) owed_round[r][k] = 1'b0;
    end
    if (ref_per_bank) owed_pay(r, 1, 1'b0);
    else if (all_done) owed_pay(r, 1, 1'b0);
  endfunction

  function automatic void owed_command();
    int b;
    b = int'(bank);
    for (int r = 0; r < RANKS; r++) begin
      if (!cs[r]) continue;

      // accounting starts at the first act or refresh after zq calibration
      if (owed_zq[r] && !owed_on[r] && cmd inside {CMD_ACT, CMD_REFAB, CMD_REFPB}) begin
        owed_on[r] = 1'b1;
        owed_restart(r, 0, 0);
      end

      case (cmd)
        CMD_MPC:   if (op == MPC_ZQCAL_LATCH) owed_zq[r] = 1'b1;
        CMD_REFPB: if (owed_on[r] && !$isunknown(bank) && b < BANKS) owed_refpb(r, b);
        CMD_REFAB: begin
          for (int k = 0; k < BANKS; k++) owed_round[r][k] = 1'b0;
          // in per-bank mode a REFab pays up to eight units and never takes the debt below zero
          if (owed_on[r]) owed_pay(r, ref_per_bank ? BANKS : 1, ref_per_bank);
        end
        CMD_SRE:   owed_in_sr[r] = 1'b1;
        CMD_SRX: begin
          // the exit owes one full refresh that counts not toward the limit until it is paid
          if (owed_on[r] && owed_in_sr[r]) owed_restart(r, 0, ref_per_bank ? BANKS : 1);
          owed_in_sr[r] = 1'b0;
        end
        CMD_MRW: begin
          // a set-point change ends the running interval, one unit of debt
          if (!$isunknown({ma, op}) && int'(ma) == MR_FSP && op[7] != owed_fsp_op[r]) begin
            owed_fsp_op[r] = op[7];
            if (owed_on[r] && !owed_in_sr[r]) begin
              for (int d = 0; d < DIES; d++) begin
                owed[r][d]++;
                owed_expired[r][d] = 1'b1;
                owed_left[r][d] = owed_interval(owed_code[r][d]);
              end
            end
          end
        end
        CMD_MRR: begin
          if (!$isunknown(ma) && int'(ma) == MR_TEMP && $onehot(cs)) begin
            for (int d = 0; d < DIES; d++) begin
              owed_reports[r][d].push_back(
                  '{code: int'(mr4[r][d][2:0]),
                  due: owed_cycle + longint'(tim.rddata_en) + longint'(tim.rdlat) + 4});
            end
          end
        end
        default:   ;
      endcase
    end
  endfunction

  function automatic void owed_check();
    for (int r = 0; r < RANKS; r++) begin
      for (int d = 0; d < (byte_mode ? DIES : 1); d++) begin
        if (owed_expired[r][d] && owed[r][d] > OWED_LIMIT) begin
          violation("refresh_owed", r, -1, $sformatf(
                    "die %0d owes %0d refresh intervals at device cycle %0d (%0.3f ns), MR4 code %0d",
                    d,
                    owed[r][d],
                    owed_cycle,
                    owed_edge_ns,
                    owed_code[r][d]
                    ));
        end
      end
    end
  endfunction

  // a refresh in the cycle of an expiry is paid before the check
  always @(posedge clk) begin
    real    edge_ns;
    longint ticks;
    edge_ns = $realtime / 1.0ns;
    ticks   = 0;
    if (owed_cycle > 0 && tck_ns > 0.0) ticks = longint'((edge_ns - owed_edge_ns) / tck_ns);
    owed_edge_ns = edge_ns;
    owed_cycle++;
    // a dram reset clears the count
    if (owed_cycle == 1 || dram_reset_n !== 1'b1) begin
      owed_reset();
    end else begin
      owed_rates();
      owed_time(ticks);
      if (cmd_valid === 1'b1 && !$isunknown({cmd, cs})) owed_command();
      owed_check();
    end
  end

endmodule
