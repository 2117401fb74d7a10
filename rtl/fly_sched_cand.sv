module fly_sched_cand
  import fly_pkg::*;
#(
    parameter int DEPTH   = RDQ_DEPTH,
    parameter int ENTRY_W = $bits(rdq_entry_t),
    // a write cas also restarts twtr on the rank of a waiting high-priority cas
    parameter bit WRITE   = 1'b0,
    parameter int IDX_W   = $clog2(DEPTH)
) (
    // entries
    input logic [DEPTH-1:0]             valid,
    input logic [DEPTH-1:0][ENTRY_W-1:0] entry,
    input logic [DEPTH-1:0][  DEPTH-1:0] older,

    // eligibility
    input logic [DEPTH-1:0]             ok,
    input logic [DEPTH-1:0]             cas,
    input logic [DEPTH-1:0]             act,
    input logic [DEPTH-1:0]             pre,
    input logic [DEPTH-1:0]             fwd,
    input logic [DEPTH-1:0][RANK_W-1:0] rank,
    input logic [DEPTH-1:0][BANK_W-1:0] bank,
    input logic [DEPTH-1:0]             hp,
    input logic [DEPTH-1:0]             old,

    // rule masks
    input logic [DEPTH-1:0] hp_act,
    input logic [DEPTH-1:0] hp_pre,
    input logic [DEPTH-1:0] hp_cas_other,
    input logic [DEPTH-1:0] old_cas_other,
    input logic [DEPTH-1:0] old_bank,
    input logic [DEPTH-1:0] hp_hit,
    input logic [DEPTH-1:0] queue_hit,
    input logic [DEPTH-1:0] ref_target,

    // previous command
    input logic                 prev_cas,
    input logic [NUM_RANKS-1:0] prev_rank_cmd,
    input logic [NUM_RANKS-1:0] prev_act_cmd,
    input logic [NUM_RANKS-1:0] prev_bank_cmd,
    input logic [   BANK_W-1:0] prev_bank,
    input logic                 prev_issue,
    input logic [    IDX_W-1:0] prev_idx,

    // high-priority commands not yet in the rule masks
    input logic [NUM_RANKS-1:0] hp_busy,
    input logic [NUM_RANKS-1:0] hp_row_rank,
    input logic [NUM_RANKS-1:0] hp_row_late,
    input logic [   BANK_W-1:0] hp_row_late_bank,

    // mode
    input logic traffic_ok,
    input logic ref_block,
    input logic poll_block,
    input logic [NUM_RANKS-1:0] poll_cs,
    input logic escape,

    // classes
    output logic hp_any,
    output logic old_any,
    output logic hit_any,
    output logic row_any,

    // class taken by the pick stage, one-hot: high priority, over-age, hit, row
    input  logic [        3:0] take,
    output logic [ENTRY_W-1:0] pick,
    output logic [  IDX_W-1:0] pick_idx,
    output logic               pick_cas,
    output logic               pick_act,
    output logic               pick_fwd,
    output logic               pick_hp
);

  // ranks other than each one with a waiting high-priority cas
  logic [NUM_RANKS-1:0] hp_busy_other;
  logic                 hp_busy_any;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      hp_busy_other[r] = (hp_busy & ~(NUM_RANKS'(1) << r)) != '0;
    end
  end

  assign hp_busy_any = hp_busy != '0;

  // candidates
  logic [DEPTH-1:0] cand;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [RANK_W-1:0] r;
      logic [BANK_W-1:0] b;
      logic free;
      logic same_bank;
      logic shadow;
      logic blocked;
      r         = rank[i];
      b         = bank[i];
      free      = hp[i] || (escape && old[i]);
      same_bank = prev_bank_cmd[r] && (prev_bank == b);

      // the previous command may have made this one illegal
      if (fwd[i]) begin
        shadow = prev_cas;
      end else if (cas[i]) begin
        shadow = prev_cas || prev_rank_cmd[r] || same_bank;
      end else if (act[i]) begin
        shadow = prev_rank_cmd[r] || prev_act_cmd[r] || same_bank;
      end else begin
        shadow = prev_rank_cmd[r] || same_bank;
      end

      blocked = shadow;
      blocked = blocked || ((act[i] || cas[i]) && ref_block && ref_target[i]);
      blocked = blocked || (poll_block && (cas[i] || fwd[i] || poll_cs[r]));
      blocked = blocked || (!free && act[i] && hp_act[i]);
      blocked = blocked || (!free && cas[i] && hp_pre[i]);
      // a cas on another rank restarts trtrs, so hold them while a
      // high-priority or over-age cas waits
      blocked = blocked || (!free && cas[i] && hp_cas_other[i]);
      blocked = blocked || (!hp[i] && !old[i] && cas[i] && old_cas_other[i]);
      blocked = blocked || (!hp[i] && !old[i] && cas[i] && old_bank[i]);
      blocked = blocked || (pre[i] && hp_hit[i] && !(escape && old[i]));
      blocked = blocked || (!hp[i] && !old[i] && pre[i] && queue_hit[i]);

      // the rule masks show a high-priority act, pre or cas two cycles late,
      // so the commands behind them are held from the cycle after
      blocked = blocked || (!free && act[i] && hp_row_rank[r]);
      blocked = blocked || (pre[i] && hp_row_late[r] && (hp_row_late_bank == b)
                         && !(escape && old[i]));
      blocked = blocked || (!free && fwd[i] && hp_busy_any);
      blocked = blocked || (!free && cas[i] && (WRITE ? hp_busy_any : hp_busy_other[r]));

      blocked = blocked || (escape && hp[i] && (cas[i] || fwd[i]));
      blocked = blocked || (prev_issue && (prev_idx == IDX_W'(i)));

      cand[i] = traffic_ok && valid[i] && ok[i] && !blocked && (cas[i] || act[i] || pre[i] || fwd[i]);
    end
  end

  // each class reduced to its oldest entry
  function automatic logic [DEPTH-1:0] oldest(input logic [DEPTH-1:0] mask,
                                                input logic [DEPTH-1:0][DEPTH-1:0] age);
    logic [DEPTH-1:0] win;
    for (int i = 0; i < DEPTH; i++) begin
      win[i] = mask[i] && ((mask & age[i]) == '0);
    end
    return win;
  endfunction

  logic [DEPTH-1:0] hp_win;
  logic [DEPTH-1:0] old_win;
  logic [DEPTH-1:0] hit_win;
  logic [DEPTH-1:0] row_win;

  assign hp_win  = oldest(cand & hp, older);
  assign old_win = oldest(cand & old, older);
  assign hit_win = oldest(cand & (cas | fwd), older);
  assign row_win = oldest(cand & (act | pre), older);

  assign hp_any  = |(cand & hp);
  assign old_any = |(cand & old);
  assign hit_any = |(cand & (cas | fwd));
  assign row_any = |(cand & (act | pre));

  // selected entry
  logic [DEPTH-1:0] sel;

  assign sel = ({DEPTH{take[0]}} & hp_win) | ({DEPTH{take[1]}} & old_win)
             | ({DEPTH{take[2]}} & hit_win) | ({DEPTH{take[3]}} & row_win);

  always_comb begin
    pick     = '0;
    pick_idx = '0;
    for (int i = 0; i < DEPTH; i++) begin
      pick     = pick | (sel[i] ? entry[i] : '0);
      pick_idx = pick_idx | (sel[i] ? IDX_W'(i) : '0);
    end
  end

  assign pick_cas = |(sel & cas);
  assign pick_act = |(sel & act);
  assign pick_fwd = |(sel & fwd);
  assign pick_hp  = |(sel & hp);

endmodule
