module fly_sched_pick
  import fly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // queue entries
    input logic       [RDQ_DEPTH-1:0]                rd_valid,
    input rdq_entry_t [RDQ_DEPTH-1:0]                rd_entry,
    input logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older,
    input logic       [WRQ_DEPTH-1:0]                wr_valid,
    input wrq_entry_t [WRQ_DEPTH-1:0]                wr_entry,
    input logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older,

    // eligibility
    input logic     [RDQ_DEPTH-1:0]                rd_cas,
    input logic     [RDQ_DEPTH-1:0][   RANK_W-1:0] rd_rank,
    input logic     [RDQ_DEPTH-1:0][   BANK_W-1:0] rd_bank,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_class,
    input logic     [RDQ_DEPTH-1:0]                rd_old_class,
    input logic     [WRQ_DEPTH-1:0][   RANK_W-1:0] wr_rank,
    input logic     [WRQ_DEPTH-1:0][   BANK_W-1:0] wr_bank,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_class,
    input logic     [WRQ_DEPTH-1:0]                wr_old_class,
    input logic     [RDQ_DEPTH-1:0]                rd_act,
    input logic     [RDQ_DEPTH-1:0]                rd_pre,
    input logic     [RDQ_DEPTH-1:0]                rd_fwd,
    input logic     [RDQ_DEPTH-1:0]                rd_ok,
    input logic     [WRQ_DEPTH-1:0]                wr_cas,
    input logic     [WRQ_DEPTH-1:0]                wr_act,
    input logic     [WRQ_DEPTH-1:0]                wr_pre,
    input logic     [WRQ_DEPTH-1:0]                wr_ok,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_act,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_pre,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_cas_other,
    input logic     [RDQ_DEPTH-1:0]                rd_old_cas_other,
    input logic     [RDQ_DEPTH-1:0]                rd_old_bank,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_hit,
    input logic     [RDQ_DEPTH-1:0]                rd_rd_hit,
    input logic     [RDQ_DEPTH-1:0]                rd_wr_hit,
    input logic     [RDQ_DEPTH-1:0]                rd_ref_target,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_act,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_pre,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_cas_other,
    input logic     [WRQ_DEPTH-1:0]                wr_old_cas_other,
    input logic     [WRQ_DEPTH-1:0]                wr_old_bank,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_hit,
    input logic     [WRQ_DEPTH-1:0]                wr_rd_hit,
    input logic     [WRQ_DEPTH-1:0]                wr_wr_hit,
    input logic     [WRQ_DEPTH-1:0]                wr_ref_target,
    input logic     [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_pending,
    input logic                                    ref_want,
    input logic                                    ref_ok,
    input logic                                    ref_moot,
    input logic                                    ref_prep,
    input logic                                    ref_starts,
    input logic                                    ref_forced,
    input phy_cmd_t                                ref_cmd,
    input logic                                    ref_same,
    input logic                                    seq_want,
    input logic                                    seq_ok,
    input phy_cmd_t                                seq_cmd,
    input logic                                    idle_want,
    input logic     [   RANK_W-1:0]                idle_rank,
    input logic     [   BANK_W-1:0]                idle_bank,
    input logic     [NUM_RANKS-1:0]                wake_want,

    // mode
    input logic traffic_en,
    input logic ref_hold,
    input logic quiesce_req,
    input logic drain,
    input logic granted,
    input logic write_turn,
    input logic escape,

    // issue this cycle
    output logic                 rd_issue,
    output logic [RDQ_IDX_W-1:0] rd_issue_idx,
    output logic                 wr_issue,
    output logic [WRQ_IDX_W-1:0] wr_issue_idx,
    output logic                 ref_ack,
    output logic                 seq_issued,

    // registered command
    output logic                      cmd_valid_q,
    output phy_cmd_t                  cmd_q,
    output logic                      fwd_q,
    output logic                      issue_valid_q,
    output cmd_e                      issue_cmd_q,
    output tag_kind_e                 issue_kind_q,
    output logic      [   PORT_W-1:0] issue_port_q,
    output logic      [   SLOT_W-1:0] issue_slot_q,
    output logic      [WRQ_IDX_W-1:0] issue_widx_q,
    output logic      [   RANK_W-1:0] issue_rank_q,
    output mrr_dst_e                  issue_mrr_dst_q,
    output logic                      hp_cas_q,
    output logic                      be_cas_q,
    output logic                      seq_cmd_q,
    output logic                      traffic_cmd_q
);

  typedef enum logic [2:0] {
    SRC_NONE,
    SRC_SEQ,
    SRC_REF,
    SRC_WAKE,
    SRC_RD,
    SRC_WR,
    SRC_IDLE
  } source_e;

  typedef enum logic [2:0] {
    KIND_CAS,
    KIND_ACT,
    KIND_PRE,
    KIND_REFPB,
    KIND_RANK,
    KIND_FWD
  } kind_e;

  // previous command, not yet in the counters seen by eligibility
  logic                 prev_rd_issue_q;
  logic [RDQ_IDX_W-1:0] prev_rd_idx_q;
  logic                 prev_wr_issue_q;
  logic [WRQ_IDX_W-1:0] prev_wr_idx_q;
  logic                 prev_ref_ack_q;
  logic                 prev_seq_issued_q;

  logic                 prev_cas;
  logic                 prev_bank_cmd;
  logic                 prev_act_like;

  assign prev_cas = fwd_q || (cmd_valid_q && ((cmd_q.cmd == CMD_RD) || (cmd_q.cmd == CMD_WR)
                  || (cmd_q.cmd == CMD_MWR) || (cmd_q.cmd == CMD_MRR)));
  assign prev_bank_cmd = (cmd_q.cmd == CMD_ACT) || (cmd_q.cmd == CMD_PRE) || (cmd_q.cmd == CMD_RD)
                       || (cmd_q.cmd == CMD_WR) || (cmd_q.cmd == CMD_MWR)
                       || (cmd_q.cmd == CMD_REFPB);
  assign prev_act_like = (cmd_q.cmd == CMD_ACT) || (cmd_q.cmd == CMD_REFPB);

  // a command that the previous one may have made illegal
  // the mask ignores the programmed values, so a limit of one cycle costs a
  // cycle here but needs no comparator
  function automatic logic shadowed(input logic [NUM_RANKS-1:0] cs, input logic [BANK_W-1:0] bank,
                                    input kind_e kind);
    logic same_rank;
    logic same_bank;
    logic blocked;
    same_rank = cmd_valid_q && ((cmd_q.cs & cs) != '0);
    same_bank = same_rank && prev_bank_cmd && (cmd_q.bank == bank);
    unique case (kind)
      KIND_FWD: blocked = prev_cas;
      KIND_CAS: blocked = prev_cas || (same_rank && !prev_bank_cmd) || same_bank;
      KIND_PRE: blocked = (same_rank && !prev_bank_cmd) || same_bank;
      KIND_ACT, KIND_REFPB: begin
        blocked = (same_rank && (!prev_bank_cmd || prev_act_like)) || same_bank;
      end
      default:  blocked = same_rank || prev_cas;
    endcase
    return blocked;
  endfunction

  function automatic kind_e kind_of(input cmd_e cmd);
    unique case (cmd)
      CMD_ACT:                 return KIND_ACT;
      CMD_PRE:                 return KIND_PRE;
      CMD_RD, CMD_WR, CMD_MWR: return KIND_CAS;
      CMD_REFPB:               return KIND_REFPB;
      default:                 return KIND_RANK;
    endcase
  endfunction

  // oldest candidate of a class
  function automatic logic [RDQ_DEPTH-1:0] oldest_rd(
      input logic [RDQ_DEPTH-1:0] cand, input logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] older);
    logic [RDQ_DEPTH-1:0] win;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      win[i] = cand[i] && ((cand & older[i]) == '0);
    end
    return win;
  endfunction

  function automatic logic [WRQ_DEPTH-1:0] oldest_wr(
      input logic [WRQ_DEPTH-1:0] cand, input logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] older);
    logic [WRQ_DEPTH-1:0] win;
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      win[i] = cand[i] && ((cand & older[i]) == '0);
    end
    return win;
  endfunction

  // a forced refresh holds new traffic off the banks it needs
  logic ref_block;

  assign ref_block = ref_want && ref_same && ref_forced && ref_starts && !prev_ref_ack_q
                  && !(ref_starts && ref_hold) && !granted && !quiesce_req;

  // read candidates
  logic                 traffic_ok;
  logic [RDQ_DEPTH-1:0] rd_cand;
  logic [RDQ_DEPTH-1:0] rd_hp;
  logic [RDQ_DEPTH-1:0] rd_old;

  assign traffic_ok = traffic_en && !quiesce_req && !granted;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic [RANK_W-1:0] r;
      logic [BANK_W-1:0] b;
      logic [NUM_RANKS-1:0] cs;
      logic hp;
      logic old;
      logic free;
      logic blocked;
      kind_e kind;
      r    = rd_rank[i];
      b    = rd_bank[i];
      cs   = NUM_RANKS'(1) << r;
      hp   = rd_hp_class[i];
      old  = rd_old_class[i];
      free = hp || (escape && old);
      if (rd_fwd[i]) begin
        kind = KIND_FWD;
      end else if (rd_cas[i]) begin
        kind = KIND_CAS;
      end else if (rd_act[i]) begin
        kind = KIND_ACT;
      end else begin
        kind = KIND_PRE;
      end

      blocked = shadowed(cs, b, kind);
      if (!rd_fwd[i]) begin
        blocked = blocked || ((rd_act[i] || rd_cas[i]) && ref_block && rd_ref_target[i]);
        blocked = blocked || (!free && rd_act[i] && rd_hp_act[i]);
        blocked = blocked || (!free && rd_cas[i] && rd_hp_pre[i]);
        // a cas on another rank restarts trtrs, so hold them while a
        // high-priority or over-age cas waits
        blocked = blocked || (!free && rd_cas[i] && rd_hp_cas_other[i]);
        blocked = blocked || (!hp && !old && rd_cas[i] && rd_old_cas_other[i]);
        blocked = blocked || (!hp && !old && rd_cas[i] && rd_old_bank[i]);
        blocked = blocked || (rd_pre[i] && rd_hp_hit[i] && !(escape && old));
        blocked = blocked || (!hp && !old && rd_pre[i]
                           && (write_turn ? rd_wr_hit[i] : rd_rd_hit[i]));
      end
      blocked = blocked || (escape && hp && (rd_cas[i] || rd_fwd[i]));
      blocked = blocked || (prev_rd_issue_q && (prev_rd_idx_q == RDQ_IDX_W'(i)));

      rd_cand[i] = traffic_ok && rd_valid[i] && rd_ok[i] && !blocked
                && (rd_cas[i] || rd_act[i] || rd_pre[i] || rd_fwd[i]);
      rd_hp[i] = hp;
      rd_old[i] = old;
    end
  end

  // write candidates
  logic [WRQ_DEPTH-1:0] wr_cand;
  logic [WRQ_DEPTH-1:0] wr_hp;
  logic [WRQ_DEPTH-1:0] wr_old;

  always_comb begin
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      logic [RANK_W-1:0] r;
      logic [BANK_W-1:0] b;
      logic [NUM_RANKS-1:0] cs;
      logic hp;
      logic old;
      logic free;
      logic blocked;
      kind_e kind;
      r    = wr_rank[i];
      b    = wr_bank[i];
      cs   = NUM_RANKS'(1) << r;
      hp   = wr_hp_class[i];
      old  = wr_old_class[i];
      free = hp || (escape && old);
      if (wr_cas[i]) begin
        kind = KIND_CAS;
      end else if (wr_act[i]) begin
        kind = KIND_ACT;
      end else begin
        kind = KIND_PRE;
      end

      blocked = shadowed(cs, b, kind);
      blocked = blocked || ((wr_act[i] || wr_cas[i]) && ref_block && wr_ref_target[i]);
      blocked = blocked || (!free && wr_act[i] && wr_hp_act[i]);
      blocked = blocked || (!free && wr_cas[i] && wr_hp_pre[i]);
      blocked = blocked || (!free && wr_cas[i] && wr_hp_cas_other[i]);
      blocked = blocked || (!hp && !old && wr_cas[i] && wr_old_cas_other[i]);
      blocked = blocked || (!hp && !old && wr_cas[i] && wr_old_bank[i]);
      blocked = blocked || (wr_pre[i] && wr_hp_hit[i] && !(escape && old));
      blocked = blocked || (!hp && !old && wr_pre[i] && (write_turn ? wr_wr_hit[i] : wr_rd_hit[i]));
      blocked = blocked || (escape && hp && wr_cas[i]);
      blocked = blocked || (prev_wr_issue_q && (prev_wr_idx_q == WRQ_IDX_W'(i)));

      wr_cand[i] = traffic_ok && wr_valid[i] && wr_ok[i] && !blocked
                && (wr_cas[i] || wr_act[i] || wr_pre[i]);
      wr_hp[i] = hp;
      wr_old[i] = old;
    end
  end

  // classes, each reduced to its oldest entry in parallel
  logic [RDQ_DEPTH-1:0] rd_hp_win;
  logic [RDQ_DEPTH-1:0] rd_old_win;
  logic [RDQ_DEPTH-1:0] rd_hit_win;
  logic [RDQ_DEPTH-1:0] rd_row_win;
  logic [WRQ_DEPTH-1:0] wr_hp_win;
  logic [WRQ_DEPTH-1:0] wr_old_win;
  logic [WRQ_DEPTH-1:0] wr_hit_win;
  logic [WRQ_DEPTH-1:0] wr_row_win;
  logic                 rd_hp_any;
  logic                 rd_old_any;
  logic                 rd_hit_any;
  logic                 rd_row_any;
  logic                 wr_hp_any;
  logic                 wr_old_any;
  logic                 wr_hit_any;
  logic                 wr_row_any;

  assign rd_hp_win  = oldest_rd(rd_cand & rd_hp, rd_older);
  assign rd_old_win = oldest_rd(rd_cand & rd_old, rd_older);
  assign rd_hit_win = oldest_rd(rd_cand & (rd_cas | rd_fwd), rd_older);
  assign rd_row_win = oldest_rd(rd_cand & (rd_act | rd_pre), rd_older);
  assign wr_hp_win  = oldest_wr(wr_cand & wr_hp, wr_older);
  assign wr_old_win = oldest_wr(wr_cand & wr_old, wr_older);
  assign wr_hit_win = oldest_wr(wr_cand & wr_cas, wr_older);
  assign wr_row_win = oldest_wr(wr_cand & (wr_act | wr_pre), wr_older);

  assign rd_hp_any  = |(rd_cand & rd_hp);
  assign rd_old_any = |(rd_cand & rd_old);
  assign rd_hit_any = |(rd_cand & (rd_cas | rd_fwd));
  assign rd_row_any = |(rd_cand & (rd_act | rd_pre));
  assign wr_hp_any  = |(wr_cand & wr_hp);
  assign wr_old_any = |(wr_cand & wr_old);
  assign wr_hit_any = |(wr_cand & wr_cas);
  assign wr_row_any = |(wr_cand & (wr_act | wr_pre));

  // refresh, sequencer, idle close and wake-up candidates
  logic                 ref_cand;
  logic                 ref_urgent;
  logic                 ref_rank_hp;
  logic                 seq_cand;
  logic                 idle_cand;
  logic                 wake_cand;
  logic [   RANK_W-1:0] wake_rank;
  logic [NUM_RANKS-1:0] wake_cs;

  always_comb begin
    ref_rank_hp = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      ref_rank_hp = ref_rank_hp || (ref_cmd.cs[r] && (hp_pending[r] != '0));
    end
    ref_urgent = ref_forced || ref_moot || (ref_cmd.cmd == CMD_PDX) || (ref_cmd.cmd == CMD_SRX);

    // an unforced request may change between the two stages, so the one
    // seen by eligibility must still be there
    ref_cand = ref_want && ref_same && !prev_ref_ack_q && !granted && (ref_ok || ref_moot)
            && !(ref_starts && ref_hold)
            && !(quiesce_req && !ref_moot && (ref_cmd.cmd != CMD_PDX))
            && !(!ref_urgent && ref_rank_hp)
            && (ref_moot || !shadowed(ref_cmd.cs, ref_cmd.bank, kind_of(ref_cmd.cmd)));

    seq_cand = granted && seq_want && seq_ok && !prev_seq_issued_q &&
        !shadowed(seq_cmd.cs, seq_cmd.bank, kind_of(seq_cmd.cmd));

    idle_cand = traffic_ok && idle_want &&
        !shadowed(NUM_RANKS'(1) << idle_rank, idle_bank, KIND_PRE);

    wake_rank = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (wake_want[r]) begin
        wake_rank = RANK_W'(r);
      end
    end
    wake_cs   = NUM_RANKS'(1) << wake_rank;
    wake_cand = drain && (wake_want != '0) && !shadowed(wake_cs, '0, KIND_RANK);
  end

  // priority
  source_e                 source;
  logic    [RDQ_DEPTH-1:0] rd_sel;
  logic    [WRQ_DEPTH-1:0] wr_sel;

  always_comb begin
    logic old_rd_first;
    old_rd_first = !write_turn;
    source = SRC_NONE;
    rd_sel = '0;
    wr_sel = '0;
    if (granted) begin
      if (seq_cand) begin
        source = SRC_SEQ;
      end
    end else if (ref_cand && ref_urgent) begin
      source = SRC_REF;
    end else if (wake_cand) begin
      source = SRC_WAKE;
    end else if (!escape && rd_hp_any) begin
      source = SRC_RD;
      rd_sel = rd_hp_win;
    end else if (!escape && wr_hp_any) begin
      source = SRC_WR;
      wr_sel = wr_hp_win;
    end else if (rd_old_any && (old_rd_first || !wr_old_any)) begin
      source = SRC_RD;
      rd_sel = rd_old_win;
    end else if (wr_old_any) begin
      source = SRC_WR;
      wr_sel = wr_old_win;
    end else if (escape && rd_hp_any) begin
      source = SRC_RD;
      rd_sel = rd_hp_win;
    end else if (escape && wr_hp_any) begin
      source = SRC_WR;
      wr_sel = wr_hp_win;
    end else if (!write_turn && rd_hit_any) begin
      source = SRC_RD;
      rd_sel = rd_hit_win;
    end else if (write_turn && wr_hit_any) begin
      source = SRC_WR;
      wr_sel = wr_hit_win;
    end else if (!write_turn && rd_row_any) begin
      source = SRC_RD;
      rd_sel = rd_row_win;
    end else if (write_turn && wr_row_any) begin
      source = SRC_WR;
      wr_sel = wr_row_win;
    end else if (ref_cand) begin
      source = SRC_REF;
    end else if (idle_cand) begin
      source = SRC_IDLE;
    end
  end

  // selected entries
  rdq_entry_t                 rd_pick;
  wrq_entry_t                 wr_pick;
  logic                       rd_pick_cas;
  logic                       rd_pick_act;
  logic                       rd_pick_fwd;
  logic                       wr_pick_cas;
  logic                       wr_pick_act;
  logic       [RDQ_IDX_W-1:0] rd_idx;
  logic       [WRQ_IDX_W-1:0] wr_idx;

  always_comb begin
    rd_pick     = '0;
    rd_pick_cas = 1'b0;
    rd_pick_act = 1'b0;
    rd_pick_fwd = 1'b0;
    rd_idx      = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_pick     = rd_pick | (rd_sel[i] ? rd_entry[i] : '0);
      rd_pick_cas = rd_pick_cas || (rd_sel[i] && rd_cas[i]);
      rd_pick_act = rd_pick_act || (rd_sel[i] && rd_act[i]);
      rd_pick_fwd = rd_pick_fwd || (rd_sel[i] && rd_fwd[i]);
      rd_idx      = rd_idx | (rd_sel[i] ? RDQ_IDX_W'(i) : '0);
    end
    wr_pick     = '0;
    wr_pick_cas = 1'b0;
    wr_pick_act = 1'b0;
    wr_idx      = '0;
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_pick     = wr_pick | (wr_sel[i] ? wr_entry[i] : '0);
      wr_pick_cas = wr_pick_cas || (wr_sel[i] && wr_cas[i]);
      wr_pick_act = wr_pick_act || (wr_sel[i] && wr_act[i]);
      wr_idx      = wr_idx | (wr_sel[i] ? WRQ_IDX_W'(i) : '0);
    end
  end

  // command to register
  logic      next_valid;
  phy_cmd_t  next_cmd;
  logic      next_fwd;
  logic      next_issue;
  cmd_e      next_issue_cmd;
  tag_kind_e next_kind;
  mrr_dst_e  next_mrr_dst;
  logic      next_hp_cas;
  logic      next_be_cas;

  always_comb begin
    next_valid     = 1'b0;
    next_cmd       = '0;
    next_fwd       = 1'b0;
    next_issue     = 1'b0;
    next_issue_cmd = CMD_NOP;
    next_kind      = TAG_READ;
    next_mrr_dst   = MRR_TO_REFRESH;
    next_hp_cas    = 1'b0;
    next_be_cas    = 1'b0;
    rd_issue       = 1'b0;
    wr_issue       = 1'b0;
    ref_ack        = 1'b0;
    seq_issued     = 1'b0;

    unique case (source)
      SRC_SEQ: begin
        next_valid = 1'b1;
        next_cmd   = seq_cmd;
        seq_issued = 1'b1;
        if (seq_cmd.cmd == CMD_MRR) begin
          next_issue     = 1'b1;
          next_issue_cmd = CMD_MRR;
          next_kind      = TAG_MRR;
          next_mrr_dst   = MRR_TO_SEQ;
        end
      end
      SRC_REF: begin
        next_valid = !ref_moot;
        next_cmd   = ref_cmd;
        ref_ack    = !ref_prep;
        if (!ref_moot && (ref_cmd.cmd == CMD_MRR)) begin
          next_issue     = 1'b1;
          next_issue_cmd = CMD_MRR;
          next_kind      = TAG_MRR;
        end
      end
      SRC_WAKE: begin
        next_valid   = 1'b1;
        next_cmd.cmd = CMD_PDX;
        next_cmd.cs  = wake_cs;
      end
      SRC_IDLE: begin
        next_valid    = 1'b1;
        next_cmd.cmd  = CMD_PRE;
        next_cmd.cs   = NUM_RANKS'(1) << idle_rank;
        next_cmd.bank = idle_bank;
      end
      SRC_RD: begin
        next_valid    = !rd_pick_fwd;
        next_fwd      = rd_pick_fwd;
        next_cmd.cs   = NUM_RANKS'(1) << rd_pick.addr.rank;
        next_cmd.bank = rd_pick.addr.bank;
        next_cmd.row  = rd_pick.addr.row;
        next_cmd.col  = rd_pick.addr.col;
        if (rd_pick_fwd || rd_pick_cas) begin
          next_cmd.cmd   = CMD_RD;
          next_issue     = 1'b1;
          next_issue_cmd = CMD_RD;
          next_kind      = rd_pick_fwd ? TAG_FWD : TAG_READ;
          rd_issue       = 1'b1;
          next_hp_cas    = |(rd_sel & rd_hp_class);
          next_be_cas    = !(|(rd_sel & rd_hp_class));
        end else if (rd_pick_act) begin
          next_cmd.cmd = CMD_ACT;
        end else begin
          next_cmd.cmd = CMD_PRE;
        end
      end
      SRC_WR: begin
        next_valid    = 1'b1;
        next_cmd.cs   = NUM_RANKS'(1) << wr_pick.addr.rank;
        next_cmd.bank = wr_pick.addr.bank;
        next_cmd.row  = wr_pick.addr.row;
        next_cmd.col  = wr_pick.addr.col;
        if (wr_pick_cas) begin
          next_cmd.cmd   = wr_pick.full ? CMD_WR : CMD_MWR;
          next_issue     = 1'b1;
          next_issue_cmd = next_cmd.cmd;
          wr_issue       = 1'b1;
          next_hp_cas    = |(wr_sel & wr_hp_class);
          next_be_cas    = !(|(wr_sel & wr_hp_class));
        end else if (wr_pick_act) begin
          next_cmd.cmd = CMD_ACT;
        end else begin
          next_cmd.cmd = CMD_PRE;
        end
      end
      default: begin
      end
    endcase
  end

  assign rd_issue_idx = rd_idx;
  assign wr_issue_idx = wr_idx;

  // lowest rank of the mask tags an mrr
  logic [RANK_W-1:0] next_rank;

  always_comb begin
    next_rank = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (next_cmd.cs[r]) begin
        next_rank = RANK_W'(r);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q       <= 1'b0;
      cmd_q             <= '0;
      fwd_q             <= 1'b0;
      issue_valid_q     <= 1'b0;
      issue_cmd_q       <= CMD_NOP;
      issue_kind_q      <= TAG_READ;
      issue_port_q      <= '0;
      issue_slot_q      <= '0;
      issue_widx_q      <= '0;
      issue_rank_q      <= '0;
      issue_mrr_dst_q   <= MRR_TO_REFRESH;
      hp_cas_q          <= 1'b0;
      be_cas_q          <= 1'b0;
      seq_cmd_q         <= 1'b0;
      traffic_cmd_q     <= 1'b0;
      prev_rd_issue_q   <= 1'b0;
      prev_rd_idx_q     <= '0;
      prev_wr_issue_q   <= 1'b0;
      prev_wr_idx_q     <= '0;
      prev_ref_ack_q    <= 1'b0;
      prev_seq_issued_q <= 1'b0;
    end else begin
      cmd_valid_q       <= next_valid;
      cmd_q             <= next_cmd;
      fwd_q             <= next_fwd;
      issue_valid_q     <= next_issue;
      issue_cmd_q       <= next_issue_cmd;
      issue_kind_q      <= next_kind;
      issue_port_q      <= rd_pick.port;
      issue_slot_q      <= rd_pick.slot;
      issue_widx_q      <= (source == SRC_WR) ? wr_idx : rd_pick.fwd_idx;
      issue_rank_q      <= next_rank;
      issue_mrr_dst_q   <= next_mrr_dst;
      hp_cas_q          <= next_hp_cas;
      be_cas_q          <= next_be_cas;
      seq_cmd_q         <= source == SRC_SEQ;
      traffic_cmd_q     <= (source == SRC_RD) || (source == SRC_WR);
      prev_rd_issue_q   <= rd_issue;
      prev_rd_idx_q     <= rd_idx;
      prev_wr_issue_q   <= wr_issue;
      prev_wr_idx_q     <= wr_idx;
      prev_ref_ack_q    <= ref_ack;
      prev_seq_issued_q <= seq_issued;
    end
  end

endmodule
