module fly_sched_rules
  import fly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // queue entries, for the rank and bank of each
    input rdq_entry_t [RDQ_DEPTH-1:0] rd_entry,
    input wrq_entry_t [WRQ_DEPTH-1:0] wr_entry,

    // refresh request, as the eligibility stage registers it
    input cmd_e              ref_cmd,
    input logic [RANK_W-1:0] ref_rank,
    input logic [BANK_W-1:0] ref_bank,

    // registered eligibility
    input logic [RDQ_DEPTH-1:0]             rd_live,
    input logic [RDQ_DEPTH-1:0]             rd_dram,
    input logic [RDQ_DEPTH-1:0]             rd_free,
    input logic [RDQ_DEPTH-1:0]             rd_cas,
    input logic [RDQ_DEPTH-1:0]             rd_act,
    input logic [RDQ_DEPTH-1:0]             rd_pre,
    input logic [RDQ_DEPTH-1:0]             rd_hp,
    input logic [RDQ_DEPTH-1:0]             rd_old,
    input logic [RDQ_DEPTH-1:0][RANK_W-1:0] rd_rank,
    input logic [RDQ_DEPTH-1:0][BANK_W-1:0] rd_bank,
    input logic [WRQ_DEPTH-1:0]             wr_live,
    input logic [WRQ_DEPTH-1:0]             wr_free,
    input logic [WRQ_DEPTH-1:0]             wr_cas,
    input logic [WRQ_DEPTH-1:0]             wr_act,
    input logic [WRQ_DEPTH-1:0]             wr_pre,
    input logic [WRQ_DEPTH-1:0]             wr_hp,
    input logic [WRQ_DEPTH-1:0]             wr_old,
    input logic [WRQ_DEPTH-1:0][RANK_W-1:0] wr_rank,
    input logic [WRQ_DEPTH-1:0][BANK_W-1:0] wr_bank,
    input logic [NUM_RANKS-1:0]             rank_sr,

    // banks of high-priority bursts still entering the queue
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_keep,

    // queue summaries for the turns and the age escape
    output logic hp_rd_ready,
    output logic hp_wr_ready,
    output logic old_rd_ready,
    output logic old_wr_ready,
    output logic old_any,
    output logic rd_ready_any,
    output logic wr_ready_any,

    // banks marked for high-priority bursts, as the eligibility stage takes them
    output logic [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_kept,

    // queued requests per bank
    output logic [NUM_RANKS-1:0][NUM_BANKS-1:0] pending_q,
    output logic [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_pending_q,

    // per entry, the summary of its own bank or rank
    output logic [RDQ_DEPTH-1:0] rd_hp_act_q,
    output logic [RDQ_DEPTH-1:0] rd_hp_pre_q,
    output logic [RDQ_DEPTH-1:0] rd_hp_cas_other_q,
    output logic [RDQ_DEPTH-1:0] rd_old_cas_other_q,
    output logic [RDQ_DEPTH-1:0] rd_old_bank_q,
    output logic [RDQ_DEPTH-1:0] rd_hp_hit_q,
    output logic [RDQ_DEPTH-1:0] rd_rd_hit_q,
    output logic [RDQ_DEPTH-1:0] rd_ref_target_q,
    output logic [WRQ_DEPTH-1:0] wr_hp_act_q,
    output logic [WRQ_DEPTH-1:0] wr_hp_pre_q,
    output logic [WRQ_DEPTH-1:0] wr_hp_cas_other_q,
    output logic [WRQ_DEPTH-1:0] wr_old_cas_other_q,
    output logic [WRQ_DEPTH-1:0] wr_old_bank_q,
    output logic [WRQ_DEPTH-1:0] wr_hp_hit_q,
    output logic [WRQ_DEPTH-1:0] wr_wr_hit_q,
    output logic [WRQ_DEPTH-1:0] wr_ref_target_q
);

  // where each entry sits
  logic [NUM_RANKS-1:0][RDQ_DEPTH-1:0]                rd_in_rank;
  logic [NUM_RANKS-1:0][WRQ_DEPTH-1:0]                wr_in_rank;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0][RDQ_DEPTH-1:0] rd_in_bank;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0][WRQ_DEPTH-1:0] wr_in_bank;
  logic [RDQ_DEPTH-1:0]                               rd_awake;
  logic [WRQ_DEPTH-1:0]                               wr_awake;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_awake[i] = !rank_sr[rd_rank[i]];
      for (int r = 0; r < NUM_RANKS; r++) begin
        rd_in_rank[r][i] = rd_rank[i] == RANK_W'(r);
        for (int b = 0; b < NUM_BANKS; b++) begin
          rd_in_bank[r][b][i] = rd_in_rank[r][i] && (rd_bank[i] == BANK_W'(b));
        end
      end
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_awake[i] = !rank_sr[wr_rank[i]];
      for (int r = 0; r < NUM_RANKS; r++) begin
        wr_in_rank[r][i] = wr_rank[i] == RANK_W'(r);
        for (int b = 0; b < NUM_BANKS; b++) begin
          wr_in_bank[r][b][i] = wr_in_rank[r][i] && (wr_bank[i] == BANK_W'(b));
        end
      end
    end
  end

  // A burst's mark is cleared in the cycle its last chunk enters, which the entry
  // itself shows only a cycle later, so the mark is held one cycle more.
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_keep_late_q;
  logic [  RDQ_DEPTH-1:0]              rd_hp_keep_q;
  logic [  WRQ_DEPTH-1:0]              wr_hp_keep_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hp_keep_late_q <= '0;
    end else begin
      hp_keep_late_q <= hp_keep;
    end
  end

  assign hp_kept = hp_keep | hp_keep_late_q;

  // summaries per bank and rank
  logic [NUM_RANKS-1:0]                hp_act_rank;
  logic [NUM_RANKS-1:0]                hp_cas_rank;
  logic [NUM_RANKS-1:0]                old_cas_rank;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_pre_bank;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_hit_bank;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] old_bank;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] rd_hit_bank;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] wr_hit_bank;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] pending;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_pending;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      hp_act_rank[r]  = |(rd_in_rank[r] & rd_act & rd_hp) || |(wr_in_rank[r] & wr_act & wr_hp);
      hp_cas_rank[r]  = |(rd_in_rank[r] & rd_cas & rd_hp) || |(wr_in_rank[r] & wr_cas & wr_hp);
      old_cas_rank[r] = |(rd_in_rank[r] & rd_cas & rd_old) || |(wr_in_rank[r] & wr_cas & wr_old);
      for (int b = 0; b < NUM_BANKS; b++) begin
        hp_pre_bank[r][b] = |(rd_in_bank[r][b] & rd_pre & rd_hp)
                         || |(wr_in_bank[r][b] & wr_pre & wr_hp);
        hp_hit_bank[r][b] = |(rd_in_bank[r][b] & rd_cas & rd_hp)
                         || |(wr_in_bank[r][b] & wr_cas & wr_hp);
        old_bank[r][b] = |(rd_in_bank[r][b] & rd_dram & rd_old)
                      || |(wr_in_bank[r][b] & wr_live & wr_old);
        rd_hit_bank[r][b] = |(rd_in_bank[r][b] & rd_cas);
        wr_hit_bank[r][b] = |(wr_in_bank[r][b] & wr_cas);
        pending[r][b] = |(rd_in_bank[r][b] & rd_dram) || |(wr_in_bank[r][b] & wr_live)
                     || hp_kept[r][b];
        hp_pending[r][b] = |(rd_in_bank[r][b] & rd_dram & rd_hp)
                        || |(wr_in_bank[r][b] & wr_live & wr_hp) || hp_kept[r][b];
      end
    end
  end

  assign hp_rd_ready  = |(rd_dram & rd_hp & rd_free);
  assign hp_wr_ready  = |(wr_live & wr_hp & wr_free);
  assign old_rd_ready = |(rd_dram & rd_old & rd_free & rd_awake);
  assign old_wr_ready = |(wr_live & wr_old & wr_free & wr_awake);
  // an over-age entry held for a high-priority burst does not start an age escape,
  // as the escape does not release it
  logic [RDQ_DEPTH-1:0] rd_kept;
  logic [WRQ_DEPTH-1:0] wr_kept;

  assign rd_kept      = (rd_act | rd_pre) & rd_hp_keep_q;
  assign wr_kept      = (wr_act | wr_pre) & wr_hp_keep_q;
  assign old_any      = |(rd_live & rd_old & rd_free & rd_awake & ~rd_kept)
                     || |(wr_live & wr_old & wr_free & wr_awake & ~wr_kept);
  assign rd_ready_any = |(rd_live & rd_free);
  assign wr_ready_any = |(wr_live & wr_free);

  // banks a refresh request needs
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] ref_target;

  always_comb begin
    ref_target = '0;
    if ((ref_cmd == CMD_REFAB) || (ref_cmd == CMD_SRE)) begin
      ref_target[ref_rank] = '1;
    end else if (ref_cmd == CMD_REFPB) begin
      ref_target[ref_rank][ref_bank] = 1'b1;
    end
  end

  // lookups by the rank and bank of each entry as the queue holds it now, so
  // that a new entry finds its own bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q          <= '0;
      hp_pending_q       <= '0;
      rd_hp_act_q        <= '0;
      rd_hp_pre_q        <= '0;
      rd_hp_cas_other_q  <= '0;
      rd_old_cas_other_q <= '0;
      rd_old_bank_q      <= '0;
      rd_hp_hit_q        <= '0;
      rd_hp_keep_q       <= '0;
      rd_rd_hit_q        <= '0;
      rd_ref_target_q    <= '0;
      wr_hp_act_q        <= '0;
      wr_hp_pre_q        <= '0;
      wr_hp_cas_other_q  <= '0;
      wr_old_cas_other_q <= '0;
      wr_old_bank_q      <= '0;
      wr_hp_hit_q        <= '0;
      wr_hp_keep_q       <= '0;
      wr_wr_hit_q        <= '0;
      wr_ref_target_q    <= '0;
    end else begin
      pending_q    <= pending;
      hp_pending_q <= hp_pending;
      for (int i = 0; i < RDQ_DEPTH; i++) begin
        logic [RANK_W-1:0] r;
        logic [BANK_W-1:0] b;
        logic [NUM_RANKS-1:0] others;
        r      = rd_entry[i].addr.rank;
        b      = rd_entry[i].addr.bank;
        others = ~(NUM_RANKS'(1) << r);
        rd_hp_act_q[i]        <= hp_act_rank[r];
        rd_hp_pre_q[i]        <= hp_pre_bank[r][b];
        rd_hp_cas_other_q[i]  <= (hp_cas_rank & others) != '0;
        rd_old_cas_other_q[i] <= (old_cas_rank & others) != '0;
        rd_old_bank_q[i]      <= old_bank[r][b];
        rd_hp_hit_q[i]        <= hp_hit_bank[r][b];
        rd_hp_keep_q[i]       <= hp_kept[r][b];
        rd_rd_hit_q[i]        <= rd_hit_bank[r][b];
        rd_ref_target_q[i]    <= ref_target[r][b];
      end
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        logic [RANK_W-1:0] r;
        logic [BANK_W-1:0] b;
        logic [NUM_RANKS-1:0] others;
        r      = wr_entry[i].addr.rank;
        b      = wr_entry[i].addr.bank;
        others = ~(NUM_RANKS'(1) << r);
        wr_hp_act_q[i]        <= hp_act_rank[r];
        wr_hp_pre_q[i]        <= hp_pre_bank[r][b];
        wr_hp_cas_other_q[i]  <= (hp_cas_rank & others) != '0;
        wr_old_cas_other_q[i] <= (old_cas_rank & others) != '0;
        wr_old_bank_q[i]      <= old_bank[r][b];
        wr_hp_hit_q[i]        <= hp_hit_bank[r][b];
        wr_hp_keep_q[i]       <= hp_kept[r][b];
        wr_wr_hit_q[i]        <= wr_hit_bank[r][b];
        wr_ref_target_q[i]    <= ref_target[r][b];
      end
    end
  end

endmodule
