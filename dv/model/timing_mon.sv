module timing_mon
  import fly_pkg::*;
  import timing_mon_pkg::*;
#(
    parameter int RANKS         = NUM_RANKS,
    parameter int BANKS         = NUM_BANKS,
    parameter int LAT_MAX       = 32,
    parameter bit CHECK_INIT    = 1'b1,
    parameter bit CHECK_CAS_ROW = 1'b0,
    parameter bit SELF_TEST     = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // active timing bank and derating of the channel
    input timing_t tim,
    input logic    derate,

    // phy outputs of one channel
    input logic              dram_reset_n,
    input logic              cmd_valid,
    input logic [       3:0] cmd,
    input logic [ RANKS-1:0] cs,
    input logic [BANK_W-1:0] bank,
    input logic [ ROW_W-1:0] row,
    input logic [  OP_W-1:0] op,
    input logic              wrdata_en,
    input logic              rddata_en,

    output logic [MON_RULES-1:0] rule_fail,
    output logic [         31:0] violations
);

  localparam int AGE_W = 11;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int HIST_W = LAT_MAX + 2;

  typedef logic [AGE_W-1:0] age_t;

  // ages in cycles since the last command of each kind, saturating
  age_t              age_act       [RANKS] [BANKS];
  age_t              age_rd        [RANKS] [BANKS];
  age_t              age_wr        [RANKS] [BANKS];
  age_t              age_pre       [RANKS] [BANKS];
  age_t              age_refpb     [RANKS] [BANKS];

  age_t              age_act_rank  [RANKS];
  age_t              age_rd_rank   [RANKS];
  age_t              age_wr_rank   [RANKS];
  age_t              age_refpb_rank[RANKS];
  age_t              age_preab     [RANKS];
  age_t              age_refab     [RANKS];
  age_t              age_pde       [RANKS];
  age_t              age_pdx       [RANKS];
  age_t              age_sre       [RANKS];
  age_t              age_srx       [RANKS];
  age_t              age_mrr       [RANKS];
  age_t              age_mrw       [RANKS];
  age_t              age_zq_start  [RANKS];
  age_t              age_zq_latch  [RANKS];
  age_t              age_faw       [RANKS] [    4];

  logic [BANK_W-1:0] act_bank      [RANKS];
  logic [BANK_W-1:0] refpb_bank    [RANKS];

  age_t              age_rd_ch;
  age_t              age_cas_ch;
  logic              cas_seen;
  logic [ RANKS-1:0] cas_rank;

  // bank and rank state
  logic [ BANKS-1:0] bank_open     [RANKS];
  logic [ BANKS-1:0] round_done    [RANKS];
  logic [ ROW_W-1:0] open_row      [RANKS] [BANKS];
  logic [ RANKS-1:0] in_pd;
  logic [ RANKS-1:0] in_sr;
  logic [ RANKS-1:0] zq_started;
  logic [ RANKS-1:0] zq_done;

  logic [HIST_W-2:0] rd_hist;
  logic [HIST_W-2:0] wr_hist;
  logic [      31:0] cycle;

  // read latency and refresh intervals are for the phy and device models
  logic              unused_timing;
  assign unused_timing = ^{tim.rdlat, tim.refi, tim.refi_pb};

  // decoded command
  logic is_act;
  logic is_rd;
  logic is_write;
  logic is_mwr;
  logic is_pre;
  logic is_preab;
  logic is_refpb;
  logic is_refab;
  logic is_sre;
  logic is_srx;
  logic is_pde;
  logic is_pdx;
  logic is_mrw;
  logic is_mrr;
  logic is_mpc;
  logic is_zq_start;
  logic is_zq_latch;
  logic is_cas;
  logic [RANKS-1:0] apply;

  assign is_act = cmd_valid && cmd == CMD_ACT;
  assign is_rd = cmd_valid && cmd == CMD_RD;
  assign is_write = cmd_valid && (cmd == CMD_WR || cmd == CMD_MWR);
  assign is_mwr = cmd_valid && cmd == CMD_MWR;
  assign is_pre = cmd_valid && cmd == CMD_PRE;
  assign is_preab = cmd_valid && cmd == CMD_PREAB;
  assign is_refpb = cmd_valid && cmd == CMD_REFPB;
  assign is_refab = cmd_valid && cmd == CMD_REFAB;
  assign is_sre = cmd_valid && cmd == CMD_SRE;
  assign is_srx = cmd_valid && cmd == CMD_SRX;
  assign is_pde = cmd_valid && cmd == CMD_PDE;
  assign is_pdx = cmd_valid && cmd == CMD_PDX;
  assign is_mrw = cmd_valid && cmd == CMD_MRW;
  assign is_mrr = cmd_valid && cmd == CMD_MRR;
  assign is_mpc = cmd_valid && cmd == CMD_MPC;
  assign is_zq_start = is_mpc && op == MPC_ZQCAL_START;
  assign is_zq_latch = is_mpc && op == MPC_ZQCAL_LATCH;
  assign is_cas = is_rd || is_write;

  // a rank in power-down or self-refresh takes no other command
  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      apply[r] = cmd_valid && cs[r] && !(in_sr[r] && !is_srx) && !(in_pd[r] && !is_pdx);
    end
  end

  // required spacing with derating
  age_t need_rcd;
  age_t need_rp_pb;
  age_t need_rp_ab;
  age_t need_ras;
  age_t need_rc;
  age_t need_rrd;

  assign need_rcd = AGE_W'(tim.rcd) + (derate ? AGE_W'(tim.d_rcd) : '0);
  assign need_rp_pb = AGE_W'(tim.rp_pb) + (derate ? AGE_W'(tim.d_rp) : '0);
  assign need_rp_ab = AGE_W'(tim.rp_ab) + (derate ? AGE_W'(tim.d_rp) : '0);
  assign need_ras = AGE_W'(tim.ras) + (derate ? AGE_W'(tim.d_ras) : '0);
  assign need_rc = AGE_W'(tim.rc) + (derate ? AGE_W'(tim.d_rc) : '0);
  assign need_rrd = AGE_W'(tim.rrd) + (derate ? AGE_W'(tim.d_rrd) : '0);

  function automatic logic early(age_t age, age_t need);
    return age < need;
  endfunction

  function automatic age_t older(age_t age);
    return age == AGE_MAX ? AGE_MAX : age + 1'b1;
  endfunction

  // data enables expected from the command history
  logic [HIST_W-1:0] rd_vec;
  logic [HIST_W-1:0] wr_vec;
  logic              lat_range_ok;
  int                rd_slot;
  int                wr_slot;
  logic              rd_en_expected;
  logic              wr_en_expected;
  logic              rd_en_overlap;
  logic              wr_en_overlap;

  assign rd_vec = {rd_hist, is_rd || is_mrr};
  assign wr_vec = {wr_hist, is_write};
  assign lat_range_ok = int'(tim.rddata_en) < LAT_MAX && int'(tim.wrlat) < LAT_MAX;
  // a latency of 0 acts as 1
  assign rd_slot = !lat_range_ok ? 0 : (tim.rddata_en == '0) ? 1 : int'(tim.rddata_en);
  assign wr_slot = !lat_range_ok ? 0 : (tim.wrlat == '0) ? 1 : int'(tim.wrlat);
  assign rd_en_expected = rd_vec[rd_slot] || rd_vec[rd_slot+1];
  assign wr_en_expected = wr_vec[wr_slot] || wr_vec[wr_slot+1];
  assign rd_en_overlap = rd_vec[rd_slot] && rd_vec[rd_slot+1];
  assign wr_en_overlap = wr_vec[wr_slot] && wr_vec[wr_slot+1];

  // rule checks
  always_comb begin
    logic b_ok;
    int   b;
    rule_fail = '0;
    b = int'(bank);
    b_ok = b < BANKS || !(is_act || is_cas || is_pre || is_refpb);
    if (b >= BANKS) b = 0;

    if (cmd_valid) begin
      if (cmd == CMD_NOP || cs == '0 || !b_ok) rule_fail[MON_BAD_COMMAND] = 1'b1;
      if ((is_cas || is_mrr) && (cs & (cs - 1'b1)) != '0) rule_fail[MON_BAD_COMMAND] = 1'b1;
      if (is_mpc && !is_zq_start && !is_zq_latch) rule_fail[MON_BAD_COMMAND] = 1'b1;
      if (CHECK_INIT && !dram_reset_n) rule_fail[MON_DRAM_RESET] = 1'b1;
    end

    for (int r = 0; r < RANKS; r++) begin
      if (cmd_valid && cs[r] && in_sr[r] && !is_srx) rule_fail[MON_SELF_REFRESH] = 1'b1;
      if (cmd_valid && cs[r] && in_pd[r] && !is_pdx) rule_fail[MON_POWER_DOWN] = 1'b1;

      if (apply[r]) begin
        // any command of the rank
        if (early(age_refab[r], AGE_W'(tim.rfc_ab))) rule_fail[MON_RFC_AB] = 1'b1;
        if (early(age_preab[r], need_rp_ab)) rule_fail[MON_RP_AB] = 1'b1;
        if (early(age_pdx[r], AGE_W'(tim.xp))) rule_fail[MON_XP] = 1'b1;
        if (early(age_mrr[r], AGE_W'(tim.mrr))) rule_fail[MON_MRR] = 1'b1;
        if (early(age_mrw[r], AGE_W'(tim.mrw))) rule_fail[MON_MRW] = 1'b1;
        if (early(age_srx[r], AGE_W'(tim.xsr))) rule_fail[MON_XSR] = 1'b1;
        if (early(age_zq_latch[r], AGE_W'(tim.zqlat))) rule_fail[MON_ZQLAT] = 1'b1;

        // activate
        if (is_act) begin
          if (CHECK_INIT && !zq_done[r]) rule_fail[MON_ZQ_ORDER] = 1'b1;
          if (bank_open[r][b]) rule_fail[MON_ACT_OPEN] = 1'b1;
          if (early(age_act[r][b], need_rc)) rule_fail[MON_RC] = 1'b1;
          if (early(age_pre[r][b], need_rp_pb)) rule_fail[MON_RP_PB] = 1'b1;
          if (early(age_refpb[r][b], AGE_W'(tim.rfc_pb))) rule_fail[MON_RFC_PB] = 1'b1;
          if (act_bank[r] != bank && early(age_act_rank[r], need_rrd)) rule_fail[MON_RRD] = 1'b1;
          if (refpb_bank[r] != bank && early(age_refpb_rank[r], AGE_W'(tim.pbr2act))) begin
            rule_fail[MON_PBR2ACT] = 1'b1;
          end
          if (early(age_faw[r][3], AGE_W'(tim.faw))) rule_fail[MON_FAW] = 1'b1;
        end

        // column commands
        if (is_cas) begin
          if (!bank_open[r][b]) rule_fail[MON_CAS_CLOSED] = 1'b1;
          if (CHECK_CAS_ROW && bank_open[r][b] && open_row[r][b] != row)
            rule_fail[MON_CAS_ROW] = 1'b1;
          if (early(age_act[r][b], need_rcd)) rule_fail[MON_RCD] = 1'b1;
          if (cas_seen && !cas_rank[r] && early(age_cas_ch, AGE_W'(tim.rtrs)))
            rule_fail[MON_RTRS] = 1'b1;
        end
        if (is_rd) begin
          if (early(age_wr_rank[r], AGE_W'(tim.wtr))) rule_fail[MON_WTR] = 1'b1;
          if (early(age_rd_rank[r], AGE_W'(tim.ccd))) rule_fail[MON_CCD] = 1'b1;
        end
        if (is_write) begin
          if (early(age_rd_ch, AGE_W'(tim.rtw))) rule_fail[MON_RTW] = 1'b1;
          if (early(age_wr_rank[r], AGE_W'(tim.ccd))) rule_fail[MON_CCD] = 1'b1;
        end
        if (is_mwr && early(age_wr[r][b], AGE_W'(tim.ccdmw))) rule_fail[MON_CCDMW] = 1'b1;

        // precharge of one bank or all banks
        for (int k = 0; k < BANKS; k++) begin
          if (((is_pre && k == b) || is_preab) && bank_open[r][k]) begin
            if (early(age_act[r][k], need_ras)) rule_fail[MON_RAS] = 1'b1;
            if (early(age_rd[r][k], AGE_W'(tim.rtp))) rule_fail[MON_RTP] = 1'b1;
            if (early(age_wr[r][k], AGE_W'(tim.wtp))) rule_fail[MON_WTP] = 1'b1;
          end
        end

        // refresh and self-refresh entry need idle banks
        if (is_refpb) begin
          if (bank_open[r][b]) rule_fail[MON_REFPB_OPEN] = 1'b1;
          if (round_done[r][b]) rule_fail[MON_REFPB_ROUND] = 1'b1;
          if (early(age_pre[r][b], need_rp_pb)) rule_fail[MON_RP_PB] = 1'b1;
          if (early(age_refpb[r][b], AGE_W'(tim.rfc_pb))) rule_fail[MON_RFC_PB] = 1'b1;
          if (early(age_refpb_rank[r], AGE_W'(tim.pbr2pbr))) rule_fail[MON_PBR2PBR] = 1'b1;
        end
        if (is_refab || is_sre) begin
          for (int k = 0; k < BANKS; k++) begin
            if (bank_open[r][k] && is_refab) rule_fail[MON_REFAB_OPEN] = 1'b1;
            if (bank_open[r][k] && is_sre) rule_fail[MON_SRE_OPEN] = 1'b1;
            if (early(age_pre[r][k], need_rp_pb)) rule_fail[MON_RP_PB] = 1'b1;
            if (early(age_refpb[r][k], AGE_W'(tim.rfc_pb))) rule_fail[MON_RFC_PB] = 1'b1;
          end
        end

        // low-power exits
        if (is_srx) begin
          if (!in_sr[r]) rule_fail[MON_SRX_STATE] = 1'b1;
          else if (early(age_sre[r], AGE_W'(tim.cke))) rule_fail[MON_CKE] = 1'b1;
        end
        if (is_pdx) begin
          if (!in_pd[r]) rule_fail[MON_PDX_STATE] = 1'b1;
          else if (early(age_pde[r], AGE_W'(tim.cke))) rule_fail[MON_CKE] = 1'b1;
        end

        // zq calibration
        if (is_zq_latch) begin
          if (CHECK_INIT && !zq_started[r]) rule_fail[MON_ZQ_ORDER] = 1'b1;
          if (early(age_zq_start[r], AGE_W'(tim.zqcal))) rule_fail[MON_ZQCAL] = 1'b1;
        end
      end
    end

    if (!lat_range_ok || wrdata_en != wr_en_expected || wr_en_overlap) rule_fail[MON_WRLAT] = 1'b1;
    if (!lat_range_ok || rddata_en != rd_en_expected || rd_en_overlap)
      rule_fail[MON_RDDATA_EN] = 1'b1;

    if (!rst_n) rule_fail = '0;
  end

  // state and ages
  always_ff @(posedge clk) begin
    if (!rst_n || !dram_reset_n) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int k = 0; k < BANKS; k++) begin
          age_act[r][k] <= AGE_MAX;
          age_rd[r][k] <= AGE_MAX;
          age_wr[r][k] <= AGE_MAX;
          age_pre[r][k] <= AGE_MAX;
          age_refpb[r][k] <= AGE_MAX;
          open_row[r][k] <= '0;
        end
        for (int n = 0; n < 4; n++) age_faw[r][n] <= AGE_MAX;
        age_act_rank[r] <= AGE_MAX;
        age_rd_rank[r] <= AGE_MAX;
        age_wr_rank[r] <= AGE_MAX;
        age_refpb_rank[r] <= AGE_MAX;
        age_preab[r] <= AGE_MAX;
        age_refab[r] <= AGE_MAX;
        age_pde[r] <= AGE_MAX;
        age_pdx[r] <= AGE_MAX;
        age_sre[r] <= AGE_MAX;
        age_srx[r] <= AGE_MAX;
        age_mrr[r] <= AGE_MAX;
        age_mrw[r] <= AGE_MAX;
        age_zq_start[r] <= AGE_MAX;
        age_zq_latch[r] <= AGE_MAX;
        act_bank[r] <= '0;
        refpb_bank[r] <= '0;
        bank_open[r] <= '0;
        round_done[r] <= '0;
      end
      in_pd <= '0;
      in_sr <= '0;
      zq_started <= '0;
      zq_done <= '0;
      age_rd_ch <= AGE_MAX;
      age_cas_ch <= AGE_MAX;
      cas_seen <= 1'b0;
      cas_rank <= '0;
    end else begin
      for (int r = 0; r < RANKS; r++) begin
        for (int k = 0; k < BANKS; k++) begin
          age_act[r][k] <= apply[r] && is_act && bank == BANK_W'(k) ? AGE_W'(1) : older(
              age_act[r][k]
          );
          age_rd[r][k] <= apply[r] && is_rd && bank == BANK_W'(k) ? AGE_W'(1) : older(age_rd[r][k]);
          age_wr[r][k] <= apply[r] && is_write && bank == BANK_W'(k) ? AGE_W'(1) : older(
              age_wr[r][k]
          );
          age_refpb[r][k] <= apply[r] && is_refpb && bank == BANK_W'(k) ? AGE_W'(1) : older(
              age_refpb[r][k]
          );
          if (apply[r] && is_pre && bank == BANK_W'(k) && bank_open[r][k])
            age_pre[r][k] <= AGE_W'(1);
          else age_pre[r][k] <= older(age_pre[r][k]);
        end
        age_act_rank[r] <= apply[r] && is_act ? AGE_W'(1) : older(age_act_rank[r]);
        age_rd_rank[r] <= apply[r] && is_rd ? AGE_W'(1) : older(age_rd_rank[r]);
        age_wr_rank[r] <= apply[r] && is_write ? AGE_W'(1) : older(age_wr_rank[r]);
        age_refpb_rank[r] <= apply[r] && is_refpb ? AGE_W'(1) : older(age_refpb_rank[r]);
        age_preab[r] <= apply[r] && is_preab ? AGE_W'(1) : older(age_preab[r]);
        age_refab[r] <= apply[r] && is_refab ? AGE_W'(1) : older(age_refab[r]);
        age_pde[r] <= apply[r] && is_pde ? AGE_W'(1) : older(age_pde[r]);
        age_pdx[r] <= apply[r] && is_pdx ? AGE_W'(1) : older(age_pdx[r]);
        age_sre[r] <= apply[r] && is_sre ? AGE_W'(1) : older(age_sre[r]);
        age_srx[r] <= apply[r] && is_srx ? AGE_W'(1) : older(age_srx[r]);
        age_mrr[r] <= apply[r] && is_mrr ? AGE_W'(1) : older(age_mrr[r]);
        age_mrw[r] <= apply[r] && (is_mrw || is_mpc) ? AGE_W'(1) : older(age_mrw[r]);
        age_zq_start[r] <= apply[r] && is_zq_start ? AGE_W'(1) : older(age_zq_start[r]);
        age_zq_latch[r] <= apply[r] && is_zq_latch ? AGE_W'(1) : older(age_zq_latch[r]);
        if (apply[r] && is_act) begin
          age_faw[r][0] <= AGE_W'(1);
          for (int n = 1; n < 4; n++) age_faw[r][n] <= older(age_faw[r][n-1]);
        end else begin
          for (int n = 0; n < 4; n++) age_faw[r][n] <= older(age_faw[r][n]);
        end

        if (apply[r]) begin
          if (is_act) begin
            act_bank[r] <= bank;
            if (int'(bank) < BANKS) begin
              bank_open[r][bank] <= 1'b1;
              open_row[r][bank]  <= row;
            end
          end
          if (is_pre && int'(bank) < BANKS) bank_open[r][bank] <= 1'b0;
          if (is_preab) bank_open[r] <= '0;
          if (is_refpb) begin
            refpb_bank[r] <= bank;
            if (int'(bank) < BANKS) begin
              // the round restarts once every bank has had its refresh
              if ((round_done[r] | (BANKS'(1) << bank)) == '1) round_done[r] <= '0;
              else round_done[r][bank] <= 1'b1;
            end
          end
          if (is_refab || is_srx) round_done[r] <= '0;
          if (is_pde) in_pd[r] <= 1'b1;
          if (is_pdx) in_pd[r] <= 1'b0;
          if (is_sre) in_sr[r] <= 1'b1;
          if (is_srx) in_sr[r] <= 1'b0;
          if (is_zq_start) zq_started[r] <= 1'b1;
          if (is_zq_latch) begin
            zq_started[r] <= 1'b0;
            if (zq_started[r]) zq_done[r] <= 1'b1;
          end
        end
      end
      age_rd_ch  <= is_rd ? AGE_W'(1) : older(age_rd_ch);
      age_cas_ch <= is_cas ? AGE_W'(1) : older(age_cas_ch);
      if (is_cas) begin
        cas_seen <= 1'b1;
        cas_rank <= cs;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_hist <= '0;
      wr_hist <= '0;
      cycle <= '0;
      violations <= '0;
    end else begin
      rd_hist <= rd_vec[HIST_W-2:0];
      wr_hist <= wr_vec[HIST_W-2:0];
      cycle <= cycle + 1'b1;
      violations <= violations + 32'($countones(rule_fail));
    end
  end

  // every rule as an immediate assertion
  `define TIMING_MON_CHECK(index, text) \
  assert (!rule_fail[index]) \
  else $error("timing_mon cycle %0d: %s, cmd %0d cs %b bank %0d op %0h", \
               cycle, text, cmd, cs, bank, op);

  always_ff @(posedge clk) begin
    if (rst_n && !SELF_TEST) begin
      `TIMING_MON_CHECK(MON_RCD, "rcd")
      `TIMING_MON_CHECK(MON_RP_PB, "rp_pb")
      `TIMING_MON_CHECK(MON_RP_AB, "rp_ab")
      `TIMING_MON_CHECK(MON_RAS, "ras")
      `TIMING_MON_CHECK(MON_RC, "rc")
      `TIMING_MON_CHECK(MON_RRD, "rrd")
      `TIMING_MON_CHECK(MON_FAW, "faw")
      `TIMING_MON_CHECK(MON_RTP, "rtp")
      `TIMING_MON_CHECK(MON_WTP, "wtp")
      `TIMING_MON_CHECK(MON_WTR, "wtr")
      `TIMING_MON_CHECK(MON_RTW, "rtw")
      `TIMING_MON_CHECK(MON_CCD, "ccd")
      `TIMING_MON_CHECK(MON_CCDMW, "ccdmw")
      `TIMING_MON_CHECK(MON_RTRS, "rtrs")
      `TIMING_MON_CHECK(MON_PBR2PBR, "pbr2pbr")
      `TIMING_MON_CHECK(MON_PBR2ACT, "pbr2act")
      `TIMING_MON_CHECK(MON_RFC_AB, "rfc_ab")
      `TIMING_MON_CHECK(MON_RFC_PB, "rfc_pb")
      `TIMING_MON_CHECK(MON_XP, "xp")
      `TIMING_MON_CHECK(MON_CKE, "cke")
      `TIMING_MON_CHECK(MON_MRR, "mrr")
      `TIMING_MON_CHECK(MON_MRW, "mrw")
      `TIMING_MON_CHECK(MON_XSR, "xsr")
      `TIMING_MON_CHECK(MON_ZQCAL, "zqcal")
      `TIMING_MON_CHECK(MON_ZQLAT, "zqlat")
      `TIMING_MON_CHECK(MON_WRLAT, "phy_wrdata_en off its wrlat slot")
      `TIMING_MON_CHECK(MON_RDDATA_EN, "phy_rddata_en off its rddata_en slot")
      `TIMING_MON_CHECK(MON_ACT_OPEN, "ACT to an open bank")
      `TIMING_MON_CHECK(MON_CAS_CLOSED, "CAS to a closed bank")
      `TIMING_MON_CHECK(MON_CAS_ROW, "CAS to a row not open")
      `TIMING_MON_CHECK(MON_REFPB_OPEN, "REFpb to an open bank")
      `TIMING_MON_CHECK(MON_REFAB_OPEN, "REFab with a bank open")
      `TIMING_MON_CHECK(MON_SRE_OPEN, "SRE with a bank open")
      `TIMING_MON_CHECK(MON_POWER_DOWN, "command to a rank in power-down")
      `TIMING_MON_CHECK(MON_SELF_REFRESH, "command to a rank in self-refresh")
      `TIMING_MON_CHECK(MON_PDX_STATE, "PDX outside power-down")
      `TIMING_MON_CHECK(MON_SRX_STATE, "SRX outside self-refresh")
      `TIMING_MON_CHECK(MON_REFPB_ROUND, "REFpb repeats a bank in its round")
      `TIMING_MON_CHECK(MON_DRAM_RESET, "command while dram_reset_n is low")
      `TIMING_MON_CHECK(MON_ZQ_ORDER, "out of ZQ calibration order")
      `TIMING_MON_CHECK(MON_BAD_COMMAND, "malformed command")
    end
  end

  `undef TIMING_MON_CHECK

endmodule
