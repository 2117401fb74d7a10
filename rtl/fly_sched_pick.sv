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
    input logic     [NUM_RANKS-1:0]                hp_want,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_act,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_pre,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_cas_other,
    input logic     [RDQ_DEPTH-1:0]                rd_old_cas_other,
    input logic     [RDQ_DEPTH-1:0]                rd_old_bank,
    input logic     [RDQ_DEPTH-1:0]                rd_hp_hit,
    input logic     [RDQ_DEPTH-1:0]                rd_rd_hit,
    input logic     [RDQ_DEPTH-1:0]                rd_ref_target,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_act,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_pre,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_cas_other,
    input logic     [WRQ_DEPTH-1:0]                wr_old_cas_other,
    input logic     [WRQ_DEPTH-1:0]                wr_old_bank,
    input logic     [WRQ_DEPTH-1:0]                wr_hp_hit,
    input logic     [WRQ_DEPTH-1:0]                wr_wr_hit,
    input logic     [WRQ_DEPTH-1:0]                wr_ref_target,
    input logic     [NUM_RANKS-1:0][NUM_BANKS-1:0] hp_pending,
    input logic                                    ref_want,
    input logic                                    ref_ok,
    input logic                                    ref_moot,
    input logic                                    ref_prep,
    input logic                                    ref_starts,
    input logic                                    ref_forced,
    input logic                                    ref_poll,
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

  // previous command per rank, by the kinds it holds off
  logic [NUM_RANKS-1:0] prev_rank_cmd;
  logic [NUM_RANKS-1:0] prev_act_cmd;
  logic [NUM_RANKS-1:0] prev_bank_cmd_rank;

  assign prev_rank_cmd      = (cmd_valid_q && !prev_bank_cmd) ? cmd_q.cs : '0;
  assign prev_act_cmd       = (cmd_valid_q && prev_act_like) ? cmd_q.cs : '0;
  assign prev_bank_cmd_rank = (cmd_valid_q && prev_bank_cmd) ? cmd_q.cs : '0;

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

  // a forced refresh holds new traffic off the banks it needs
  logic ref_block;

  assign ref_block = ref_want && ref_same && ref_forced && ref_starts && !prev_ref_ack_q
                  && !(ref_starts && ref_hold) && !granted && !quiesce_req;

  // a forced poll whose rank is awake and ready holds every cas and forward
  // of the channel, and all traffic to its rank, because a write stream
  // restarts twtr every two cycles and the mrr would wait for it to end
  logic                 poll_block;
  logic [NUM_RANKS-1:0] poll_cs;

  assign poll_block = ref_poll && ref_same && !prev_ref_ack_q && !granted && !quiesce_req;
  assign poll_cs = ref_cmd.cs;

  // a high-priority act or pre stands in for the rule masks until they show it
  logic                 hp_open_q;
  logic                 hp_row_q;
  logic                 hp_row_late_q;
  logic [NUM_RANKS-1:0] hp_row_cs_q;
  logic [   BANK_W-1:0] hp_row_bank_q;
  logic [NUM_RANKS-1:0] hp_row_rank;
  logic [NUM_RANKS-1:0] hp_row_late;
  logic [NUM_RANKS-1:0] hp_busy;

  assign hp_row_rank = (hp_row_q ? cmd_q.cs : '0) | hp_row_late;
  assign hp_row_late = hp_row_late_q ? hp_row_cs_q : '0;
  assign hp_busy     = escape ? '0 : (hp_want | (hp_open_q ? cmd_q.cs : '0));

  // read and write candidates
  logic                   traffic_ok;
  logic       [      3:0] rd_take;
  logic       [      3:0] wr_take;
  logic                   rd_hp_any;
  logic                   rd_old_any;
  logic                   rd_hit_any;
  logic                   rd_row_any;
  logic                   wr_hp_any;
  logic                   wr_old_any;
  logic                   wr_hit_any;
  logic                   wr_row_any;
  // verilator lint_off UNUSEDSIGNAL
  // the class and dependency bits of a picked entry are not needed here, and
  // a write is never a forward
  rdq_entry_t             rd_pick;
  wrq_entry_t             wr_pick;
  logic                   wr_pick_fwd;
  // verilator lint_on UNUSEDSIGNAL
  logic [RDQ_IDX_W-1:0]   rd_idx;
  logic [WRQ_IDX_W-1:0]   wr_idx;
  logic                   rd_pick_cas;
  logic                   rd_pick_act;
  logic                   rd_pick_fwd;
  logic                   rd_pick_hp;
  logic                   wr_pick_cas;
  logic                   wr_pick_act;
  logic                   wr_pick_hp;

  assign traffic_ok = traffic_en && !quiesce_req && !granted;

  fly_sched_cand #(
      .DEPTH  (RDQ_DEPTH),
      .ENTRY_W($bits(rdq_entry_t)),
      .WRITE  (1'b0)
  ) u_rd_cand (
      .valid           (rd_valid),
      .entry           (rd_entry),
      .older           (rd_older),
      .ok              (rd_ok),
      .cas             (rd_cas),
      .act             (rd_act),
      .pre             (rd_pre),
      .fwd             (rd_fwd),
      .rank            (rd_rank),
      .bank            (rd_bank),
      .hp              (rd_hp_class),
      .old             (rd_old_class),
      .hp_act          (rd_hp_act),
      .hp_pre          (rd_hp_pre),
      .hp_cas_other    (rd_hp_cas_other),
      .old_cas_other   (rd_old_cas_other),
      .old_bank        (rd_old_bank),
      .hp_hit          (rd_hp_hit),
      .queue_hit       (rd_rd_hit),
      .ref_target      (rd_ref_target),
      .prev_cas        (prev_cas),
      .prev_rank_cmd   (prev_rank_cmd),
      .prev_act_cmd    (prev_act_cmd),
      .prev_bank_cmd   (prev_bank_cmd_rank),
      .prev_bank       (cmd_q.bank),
      .prev_issue      (prev_rd_issue_q),
      .prev_idx        (prev_rd_idx_q),
      .hp_busy         (hp_busy),
      .hp_row_rank     (hp_row_rank),
      .hp_row_late     (hp_row_late),
      .hp_row_late_bank(hp_row_bank_q),
      .traffic_ok      (traffic_ok),
      .ref_block       (ref_block),
      .poll_block      (poll_block),
      .poll_cs         (poll_cs),
      .escape          (escape),
      .hp_any          (rd_hp_any),
      .old_any         (rd_old_any),
      .hit_any         (rd_hit_any),
      .row_any         (rd_row_any),
      .take            (rd_take),
      .pick            (rd_pick),
      .pick_idx        (rd_idx),
      .pick_cas        (rd_pick_cas),
      .pick_act        (rd_pick_act),
      .pick_fwd        (rd_pick_fwd),
      .pick_hp         (rd_pick_hp)
  );

  fly_sched_cand #(
      .DEPTH  (WRQ_DEPTH),
      .ENTRY_W($bits(wrq_entry_t)),
      .WRITE  (1'b1)
  ) u_wr_cand (
      .valid           (wr_valid),
      .entry           (wr_entry),
      .older           (wr_older),
      .ok              (wr_ok),
      .cas             (wr_cas),
      .act             (wr_act),
      .pre             (wr_pre),
      .fwd             ('0),
      .rank            (wr_rank),
      .bank            (wr_bank),
      .hp              (wr_hp_class),
      .old             (wr_old_class),
      .hp_act          (wr_hp_act),
      .hp_pre          (wr_hp_pre),
      .hp_cas_other    (wr_hp_cas_other),
      .old_cas_other   (wr_old_cas_other),
      .old_bank        (wr_old_bank),
      .hp_hit          (wr_hp_hit),
      .queue_hit       (wr_wr_hit),
      .ref_target      (wr_ref_target),
      .prev_cas        (prev_cas),
      .prev_rank_cmd   (prev_rank_cmd),
      .prev_act_cmd    (prev_act_cmd),
      .prev_bank_cmd   (prev_bank_cmd_rank),
      .prev_bank       (cmd_q.bank),
      .prev_issue      (prev_wr_issue_q),
      .prev_idx        (prev_wr_idx_q),
      .hp_busy         (hp_busy),
      .hp_row_rank     (hp_row_rank),
      .hp_row_late     (hp_row_late),
      .hp_row_late_bank(hp_row_bank_q),
      .traffic_ok      (traffic_ok),
      .ref_block       (ref_block),
      .poll_block      (poll_block),
      .poll_cs         (poll_cs),
      .escape          (escape),
      .hp_any          (wr_hp_any),
      .old_any         (wr_old_any),
      .hit_any         (wr_hit_any),
      .row_any         (wr_row_any),
      .take            (wr_take),
      .pick            (wr_pick),
      .pick_idx        (wr_idx),
      .pick_cas        (wr_pick_cas),
      .pick_act        (wr_pick_act),
      .pick_fwd        (wr_pick_fwd),
      .pick_hp         (wr_pick_hp)
  );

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
            && !(!ref_urgent && (ref_cmd.cmd == CMD_MRR) && (hp_busy != '0))
            && (ref_moot || !shadowed(ref_cmd.cs, ref_cmd.bank, kind_of(ref_cmd.cmd)));

    seq_cand = granted && seq_want && seq_ok && !prev_seq_issued_q &&
        !shadowed(seq_cmd.cs, seq_cmd.bank, kind_of(seq_cmd.cmd));

    // idle close sees queued requests three cycles late, so it also waits
    // while the rank has a high-priority cas to make
    idle_cand = traffic_ok && idle_want && !hp_busy[idle_rank] && !(poll_block && poll_cs[idle_rank])
        && !shadowed(NUM_RANKS'(1) << idle_rank, idle_bank, KIND_PRE);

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
  source_e source;

  always_comb begin
    logic old_rd_first;
    old_rd_first = !write_turn;
    source = SRC_NONE;
    rd_take = '0;
    wr_take = '0;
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
      rd_take[0] = 1'b1;
    end else if (!escape && wr_hp_any) begin
      source = SRC_WR;
      wr_take[0] = 1'b1;
    end else if (rd_old_any && (old_rd_first || !wr_old_any)) begin
      source = SRC_RD;
      rd_take[1] = 1'b1;
    end else if (wr_old_any) begin
      source = SRC_WR;
      wr_take[1] = 1'b1;
    end else if (escape && rd_hp_any) begin
      source = SRC_RD;
      rd_take[0] = 1'b1;
    end else if (escape && wr_hp_any) begin
      source = SRC_WR;
      wr_take[0] = 1'b1;
    end else if (!write_turn && rd_hit_any) begin
      source = SRC_RD;
      rd_take[2] = 1'b1;
    end else if (write_turn && wr_hit_any) begin
      source = SRC_WR;
      wr_take[2] = 1'b1;
    end else if (!write_turn && rd_row_any) begin
      source = SRC_RD;
      rd_take[3] = 1'b1;
    end else if (write_turn && wr_row_any) begin
      source = SRC_WR;
      wr_take[3] = 1'b1;
    end else if (ref_cand) begin
      source = SRC_REF;
    end else if (idle_cand) begin
      source = SRC_IDLE;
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
  logic      next_hp_open;
  logic      next_hp_row;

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
    next_hp_open   = 1'b0;
    next_hp_row    = 1'b0;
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
          next_hp_cas    = rd_pick_hp;
          next_be_cas    = !rd_pick_hp;
        end else if (rd_pick_act) begin
          next_cmd.cmd = CMD_ACT;
          next_hp_open = rd_pick_hp;
          next_hp_row  = rd_pick_hp;
        end else begin
          next_cmd.cmd = CMD_PRE;
          next_hp_row  = rd_pick_hp;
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
          next_hp_cas    = wr_pick_hp;
          next_be_cas    = !wr_pick_hp;
        end else if (wr_pick_act) begin
          next_cmd.cmd = CMD_ACT;
          next_hp_open = wr_pick_hp;
          next_hp_row  = wr_pick_hp;
        end else begin
          next_cmd.cmd = CMD_PRE;
          next_hp_row  = wr_pick_hp;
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
      hp_open_q         <= 1'b0;
      hp_row_q          <= 1'b0;
      hp_row_late_q     <= 1'b0;
      hp_row_cs_q       <= '0;
      hp_row_bank_q     <= '0;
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
      hp_open_q         <= next_hp_open;
      hp_row_q          <= next_hp_row;
      hp_row_late_q     <= hp_row_q;
      hp_row_cs_q       <= cmd_q.cs;
      hp_row_bank_q     <= cmd_q.bank;
    end
  end

endmodule
