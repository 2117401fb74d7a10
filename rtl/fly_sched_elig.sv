module fly_sched_elig
  import fly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // queue entries
    input logic       [RDQ_DEPTH-1:0] rd_valid,
    input rdq_entry_t [RDQ_DEPTH-1:0] rd_entry,
    input logic       [WRQ_DEPTH-1:0] wr_valid,
    input wrq_entry_t [WRQ_DEPTH-1:0] wr_entry,

    // refresh unit and sequencer requests
    input logic                     ref_valid,
    input cmd_e                     ref_cmd,
    input logic     [   RANK_W-1:0] ref_rank,
    input logic     [   BANK_W-1:0] ref_bank,
    input logic                     ref_forced,
    input logic     [NUM_RANKS-1:0] ref_rank_pd,
    input logic     [NUM_RANKS-1:0] ref_rank_sr,
    input logic                     seq_valid,
    input phy_cmd_t                 seq_cmd,

    // timing checker and bank table, next state
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            act_ok,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            pre_ok,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            rd_ok,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            wr_ok,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            mwr_ok,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            refpb_ok,
    input logic [NUM_RANKS-1:0]                           preab_ok,
    input logic [NUM_RANKS-1:0]                           refab_ok,
    input logic [NUM_RANKS-1:0]                           sre_ok,
    input logic [NUM_RANKS-1:0]                           pde_ok,
    input logic [NUM_RANKS-1:0]                           pdx_ok,
    input logic [NUM_RANKS-1:0]                           srx_ok,
    input logic [NUM_RANKS-1:0]                           mrr_ok,
    input logic [NUM_RANKS-1:0]                           mrw_ok,
    input logic [NUM_RANKS-1:0]                           zqlatch_ok,
    input logic                                           fwd_ok,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            bank_open,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] bank_row,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            bank_idle,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            bank_kept,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            bank_pending,
    input logic [NUM_RANKS-1:0]                           rank_pd,
    input logic [NUM_RANKS-1:0]                           rank_sr,

    // per entry: next command wanted and its timers met
    output logic [RDQ_DEPTH-1:0] rd_cas_q,
    output logic [RDQ_DEPTH-1:0][RANK_W-1:0] rd_rank_q,
    output logic [RDQ_DEPTH-1:0][BANK_W-1:0] rd_bank_q,
    output logic [RDQ_DEPTH-1:0] rd_hp_q,
    output logic [RDQ_DEPTH-1:0] rd_old_q,
    output logic [WRQ_DEPTH-1:0][RANK_W-1:0] wr_rank_q,
    output logic [WRQ_DEPTH-1:0][BANK_W-1:0] wr_bank_q,
    output logic [WRQ_DEPTH-1:0] wr_hp_q,
    output logic [WRQ_DEPTH-1:0] wr_old_q,
    output logic [RDQ_DEPTH-1:0] rd_act_q,
    output logic [RDQ_DEPTH-1:0] rd_pre_q,
    output logic [RDQ_DEPTH-1:0] rd_fwd_q,
    output logic [RDQ_DEPTH-1:0] rd_ok_q,
    output logic [WRQ_DEPTH-1:0] wr_cas_q,
    output logic [WRQ_DEPTH-1:0] wr_act_q,
    output logic [WRQ_DEPTH-1:0] wr_pre_q,
    output logic [WRQ_DEPTH-1:0] wr_ok_q,
    output logic [NUM_RANKS-1:0] hp_want_q,
    // per-entry state for the summaries
    output logic [RDQ_DEPTH-1:0] rd_live_q,
    output logic [RDQ_DEPTH-1:0] rd_dram_q,
    output logic [RDQ_DEPTH-1:0] rd_free_q,
    output logic [WRQ_DEPTH-1:0] wr_live_q,
    output logic [WRQ_DEPTH-1:0] wr_free_q,

    // refresh request as it will be issued
    output logic                  ref_want_q,
    output logic                  ref_ok_q,
    output logic                  ref_moot_q,
    output logic                  ref_prep_q,
    output logic                  ref_starts_q,
    output logic                  ref_forced_q,
    output logic                  ref_poll_q,
    output phy_cmd_t              ref_cmd_q,
    output cmd_e                  ref_req_cmd_q,
    output logic     [RANK_W-1:0] ref_req_rank_q,
    output logic     [BANK_W-1:0] ref_req_bank_q,

    // sequencer command
    output logic     seq_want_q,
    output logic     seq_ok_q,
    output phy_cmd_t seq_cmd_q,

    // idle close and quiesce wake-up
    output logic                 idle_want_q,
    output logic [   RANK_W-1:0] idle_rank_q,
    output logic [   BANK_W-1:0] idle_bank_q,
    output logic [NUM_RANKS-1:0] wake_want_q
);

  localparam logic [MA_W-1:0] MR4 = MA_W'(4);

  // read entries
  logic [RDQ_DEPTH-1:0] rd_cas;
  logic [RDQ_DEPTH-1:0] rd_act;
  logic [RDQ_DEPTH-1:0] rd_pre;
  logic [RDQ_DEPTH-1:0] rd_fwd;
  logic [RDQ_DEPTH-1:0] rd_ok_d;
  logic [RDQ_DEPTH-1:0] rd_hit;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic [RANK_W-1:0] r;
      logic [BANK_W-1:0] b;
      logic open;
      logic same_row;
      logic may_open;
      logic dram;
      logic kept;
      r = rd_entry[i].addr.rank;
      b = rd_entry[i].addr.bank;
      open = bank_open[r][b];
      same_row = bank_row[r][b] == rd_entry[i].addr.row;
      may_open = !rd_entry[i].blocked || rd_entry[i].hp;
      dram = rd_valid[i] && !rd_entry[i].fwd;
      kept = bank_kept[r][b] && !rd_entry[i].hp;

      rd_fwd[i] = rd_valid[i] && rd_entry[i].fwd && !rd_entry[i].blocked;
      rd_hit[i] = dram && open && same_row;
      rd_cas[i] = rd_hit[i] && !rd_entry[i].blocked;
      rd_act[i] = dram && may_open && !open;
      rd_pre[i] = dram && may_open && open && !same_row;

      rd_ok_d[i] = (rd_fwd[i] && fwd_ok) || (rd_cas[i] && rd_ok[r][b])
                 || (rd_act[i] && act_ok[r][b] && !kept) || (rd_pre[i] && pre_ok[r][b] && !kept);
    end
  end

  // write entries
  logic [WRQ_DEPTH-1:0] wr_cas;
  logic [WRQ_DEPTH-1:0] wr_act;
  logic [WRQ_DEPTH-1:0] wr_pre;
  logic [WRQ_DEPTH-1:0] wr_ok_d;
  logic [WRQ_DEPTH-1:0] wr_hit;

  always_comb begin
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      logic [RANK_W-1:0] r;
      logic [BANK_W-1:0] b;
      logic open;
      logic same_row;
      logic may_open;
      logic cas_ok;
      logic kept;
      r = wr_entry[i].addr.rank;
      b = wr_entry[i].addr.bank;
      open = bank_open[r][b];
      same_row = bank_row[r][b] == wr_entry[i].addr.row;
      may_open = !wr_entry[i].blocked || wr_entry[i].hp;
      cas_ok = wr_entry[i].full ? wr_ok[r][b] : mwr_ok[r][b];
      kept = bank_kept[r][b] && !wr_entry[i].hp;

      wr_hit[i] = wr_valid[i] && open && same_row;
      wr_cas[i] = wr_hit[i] && !wr_entry[i].blocked;
      wr_act[i] = wr_valid[i] && may_open && !open;
      wr_pre[i] = wr_valid[i] && may_open && open && !same_row;

      wr_ok_d[i] = (wr_cas[i] && cas_ok) || (wr_act[i] && act_ok[r][b] && !kept)
                 || (wr_pre[i] && pre_ok[r][b] && !kept);
    end
  end

  // ranks with a high-priority cas wanted
  logic [NUM_RANKS-1:0] hp_want;

  always_comb begin
    hp_want = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      if (rd_cas[i] && rd_entry[i].hp) begin
        hp_want[rd_entry[i].addr.rank] = 1'b1;
      end
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      if (wr_cas[i] && wr_entry[i].hp) begin
        hp_want[wr_entry[i].addr.rank] = 1'b1;
      end
    end
  end

  // refresh request: the precharge it needs comes first
  logic     ref_want;
  logic     ref_ok;
  logic     ref_moot;
  logic     ref_prep;
  logic     ref_starts;
  phy_cmd_t ref_phy;

  always_comb begin
    logic rank_open;
    logic bank_is_open;
    rank_open    = |bank_open[ref_rank];
    bank_is_open = bank_open[ref_rank][ref_bank];

    ref_phy      = '0;
    ref_phy.cmd  = ref_cmd;
    ref_phy.cs   = NUM_RANKS'(1) << ref_rank;
    ref_phy.bank = ref_bank;
    ref_phy.ma   = MR4;
    ref_want     = ref_valid;
    ref_ok       = 1'b0;
    ref_moot     = 1'b0;
    ref_prep     = 1'b0;
    ref_starts   = 1'b0;

    unique case (ref_cmd)
      CMD_REFAB, CMD_SRE: begin
        ref_starts = 1'b1;
        if (rank_open) begin
          ref_prep    = 1'b1;
          ref_phy.cmd = CMD_PREAB;
          ref_ok      = preab_ok[ref_rank];
        end else if (ref_cmd == CMD_REFAB) begin
          ref_ok = refab_ok[ref_rank];
        end else begin
          ref_ok = sre_ok[ref_rank];
        end
      end
      CMD_REFPB: begin
        ref_starts = 1'b1;
        if (bank_is_open) begin
          ref_prep    = 1'b1;
          ref_phy.cmd = CMD_PRE;
          ref_ok      = pre_ok[ref_rank][ref_bank];
        end else begin
          ref_ok = refpb_ok[ref_rank][ref_bank];
        end
      end
      CMD_SRX: begin
        ref_starts = 1'b1;
        ref_moot   = !rank_sr[ref_rank];
        ref_ok     = srx_ok[ref_rank];
      end
      CMD_MRR: begin
        ref_ok = mrr_ok[ref_rank];
      end
      CMD_PDE: begin
        ref_ok = pde_ok[ref_rank];
      end
      CMD_PDX: begin
        ref_moot = !rank_pd[ref_rank];
        ref_ok   = pdx_ok[ref_rank];
      end
      default: begin
        ref_want = 1'b0;
      end
    endcase
  end

  // sequencer command, legal on every rank of its mask
  logic seq_ok;

  always_comb begin
    seq_ok = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic rank_ok;
      unique case (seq_cmd.cmd)
        CMD_ACT:   rank_ok = act_ok[r][seq_cmd.bank];
        CMD_RD:    rank_ok = rd_ok[r][seq_cmd.bank];
        CMD_WR:    rank_ok = wr_ok[r][seq_cmd.bank];
        CMD_MWR:   rank_ok = mwr_ok[r][seq_cmd.bank];
        CMD_PRE:   rank_ok = pre_ok[r][seq_cmd.bank];
        CMD_PREAB: rank_ok = preab_ok[r];
        CMD_REFAB: rank_ok = refab_ok[r];
        CMD_REFPB: rank_ok = refpb_ok[r][seq_cmd.bank];
        CMD_MRW:   rank_ok = mrw_ok[r];
        CMD_MRR:   rank_ok = mrr_ok[r];
        CMD_PDE:   rank_ok = pde_ok[r];
        CMD_PDX:   rank_ok = pdx_ok[r];
        CMD_SRE:   rank_ok = sre_ok[r];
        CMD_SRX:   rank_ok = srx_ok[r];
        CMD_MPC:   rank_ok = (seq_cmd.op == MPC_ZQCAL_LATCH) ? zqlatch_ok[r] : mrw_ok[r];
        default:   rank_ok = 1'b0;
      endcase
      if (seq_cmd.cs[r] && !rank_ok) begin
        seq_ok = 1'b0;
      end
    end
  end

  // idle close, lowest bank first
  logic                 idle_want;
  logic [   RANK_W-1:0] idle_rank;
  logic [   BANK_W-1:0] idle_bank;
  logic [NUM_RANKS-1:0] wake_want;

  always_comb begin
    idle_want = 1'b0;
    idle_rank = '0;
    idle_bank = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (bank_idle[r][b] && bank_open[r][b] && !bank_pending[r][b] && pre_ok[r][b]) begin
          idle_want = 1'b1;
          idle_rank = RANK_W'(r);
          idle_bank = BANK_W'(b);
        end
      end
    end
    wake_want = pdx_ok;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_cas_q       <= '0;
      rd_live_q      <= '0;
      rd_dram_q      <= '0;
      rd_free_q      <= '0;
      wr_live_q      <= '0;
      wr_free_q      <= '0;
      rd_rank_q      <= '0;
      rd_bank_q      <= '0;
      rd_hp_q        <= '0;
      rd_old_q       <= '0;
      wr_rank_q      <= '0;
      wr_bank_q      <= '0;
      wr_hp_q        <= '0;
      wr_old_q       <= '0;
      rd_act_q       <= '0;
      rd_pre_q       <= '0;
      rd_fwd_q       <= '0;
      rd_ok_q        <= '0;
      wr_cas_q       <= '0;
      wr_act_q       <= '0;
      wr_pre_q       <= '0;
      wr_ok_q        <= '0;
      hp_want_q      <= '0;
      ref_want_q     <= 1'b0;
      ref_ok_q       <= 1'b0;
      ref_moot_q     <= 1'b0;
      ref_prep_q     <= 1'b0;
      ref_starts_q   <= 1'b0;
      ref_forced_q   <= 1'b0;
      ref_poll_q     <= 1'b0;
      ref_cmd_q      <= '0;
      ref_req_cmd_q  <= CMD_NOP;
      ref_req_rank_q <= '0;
      ref_req_bank_q <= '0;
      seq_want_q     <= 1'b0;
      seq_ok_q       <= 1'b0;
      seq_cmd_q      <= '0;
      idle_want_q    <= 1'b0;
      idle_rank_q    <= '0;
      idle_bank_q    <= '0;
      wake_want_q    <= '0;
    end else begin
      rd_cas_q  <= rd_cas;
      rd_live_q <= rd_valid;
      wr_live_q <= wr_valid;
      for (int i = 0; i < RDQ_DEPTH; i++) begin
        rd_dram_q[i] <= rd_valid[i] && !rd_entry[i].fwd;
        rd_free_q[i] <= !rd_entry[i].blocked;
      end
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        wr_free_q[i] <= !wr_entry[i].blocked;
      end
      for (int i = 0; i < RDQ_DEPTH; i++) begin
        rd_rank_q[i] <= rd_entry[i].addr.rank;
        rd_bank_q[i] <= rd_entry[i].addr.bank;
        rd_hp_q[i]   <= rd_entry[i].hp;
        rd_old_q[i]  <= rd_entry[i].old && !rd_entry[i].hp;
      end
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        wr_rank_q[i] <= wr_entry[i].addr.rank;
        wr_bank_q[i] <= wr_entry[i].addr.bank;
        wr_hp_q[i]   <= wr_entry[i].hp;
        wr_old_q[i]  <= wr_entry[i].old && !wr_entry[i].hp;
      end
      rd_act_q <= rd_act;
      rd_pre_q <= rd_pre;
      rd_fwd_q <= rd_fwd;
      rd_ok_q <= rd_ok_d;
      wr_cas_q <= wr_cas;
      wr_act_q <= wr_act;
      wr_pre_q <= wr_pre;
      wr_ok_q <= wr_ok_d;
      hp_want_q <= hp_want;
      ref_want_q <= ref_want;
      ref_ok_q       <= ref_ok && !(ref_rank_pd[ref_rank] && (ref_cmd != CMD_PDX))
                     && !(ref_rank_sr[ref_rank] && (ref_cmd != CMD_SRX));
      ref_moot_q <= ref_moot;
      ref_prep_q <= ref_prep;
      ref_starts_q <= ref_starts;
      ref_forced_q <= ref_forced;
      ref_poll_q <= ref_valid && ref_forced && (ref_cmd == CMD_MRR) && mrw_ok[ref_rank]
                 && !ref_rank_pd[ref_rank] && !ref_rank_sr[ref_rank];
      ref_cmd_q <= ref_phy;
      ref_req_cmd_q <= ref_cmd;
      ref_req_rank_q <= ref_rank;
      ref_req_bank_q <= ref_bank;
      seq_want_q <= seq_valid;
      seq_ok_q <= seq_ok;
      seq_cmd_q <= seq_cmd;
      idle_want_q <= idle_want;
      idle_rank_q <= idle_rank;
      idle_bank_q <= idle_bank;
      wake_want_q <= wake_want;
    end
  end

endmodule
